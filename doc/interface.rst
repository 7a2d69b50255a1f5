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
core reset also reaches every port, where it stops stamping but not the
streams.

+-------------------+---------------------------------------------------------------+
| Reset             | Effect                                                        |
+===================+===============================================================+
| ``rst_n`` alone   | Registers, PHC, merger, log buffer and DMA return to their    |
|                   | reset values. No APB transfer completes (``pready`` is low)   |
|                   | and no AXI request is made while it is asserted. The TX and   |
|                   | RX streams keep flowing. A TX frame whose SOF the MAC took    |
|                   | before the reset fell finishes as it began, so a one-step     |
|                   | Sync is rewritten whole. An RX frame in flight passes whole,  |
|                   | and loses its sideband unless it ends within two port cycles  |
|                   | (see RX stream). Frames that start during the reset pass      |
|                   | unchanged and unstamped. Nothing is recorded until the core   |
|                   | leaves reset and the ports are enabled and reacquire.         |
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
stops two port cycles later. The event flags of the stamping logic are reset
with the writer, not with the stream, so an event the port took before the
reset fell still reaches the writer. A SOF or decision taken at the last edge
before ``port_rst_n[p]`` falls, and an RX event whose sequenceId beat was
taken at that edge, are written to the log like any other, or added to the
loss count if they are still waiting in the writer when it stops. The writer
starts again one port cycle before the TX stream opens, so the first frame
after a reset is recorded (as lost while the port is not yet acquired). A
decision offered while the port is in reset is ignored. The port's settings
(enable and latencies) are kept through a port reset and cleared only by the
core reset. What each stream shows when a reset starts or ends in the middle
of a frame is given with the stream below.

After a port reset, a core reset or a restart of the port's time logic (see
Clock-alive detection), the port's local time starts again from zero. It is
valid again once a step the core sends afterwards (the port-only acquisition
step or a PHC step) has been applied at the port, or once the port has locked.
A port can lock with no step only when its time was already within 100 ns of
the PHC, as after a core reset while the PHC is near its reset time. Until
then a one-step Sync passes unchanged and an RX frame gets no sideband. Both
are decided at the frame's SOF, so a frame that is in flight when local time
becomes valid keeps the treatment it started with. TX and RX events keep their
stamps while local time is not valid, and the log marks them by the port's
lock state, which is low until the port has been acquired and locked again.

Local time is cleared at the edge at which the event writer stops, not when
a reset falls, so neither stream's watermark carries the cleared time while
the writer still runs. It leaves reset at the edge the writer does. A
restart of the port's time logic stops the writer in the same way. The
writer stops two port cycles after the restart is seen on a running clock
and starts again about four port cycles after the restart ends, so it is
stopped for at least two port cycles. Unlike a port reset, a restart leaves
the TX and RX streams open and the stamp units running. An event they give
while the writer is stopped is dropped and counted as in a port reset (see
Writer), and a two-step capture is dropped without a count.

For example, a port whose clock stops with a step outstanding is restarted
while the clock is stopped. When the clock runs again, the writer sees two
more port cycles of the old local time and then stops, and it starts again
with local time counting up from zero in epoch 0.

A port or core reset that falls and rises while the port's clock is stopped
is seen neither by the writer nor by the counter. The port time core, which
does see it, then drops the port's markers and restarts its time logic (see
Clock-alive detection).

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
``tlast``, ``tuser``) in ``port_clk[p]``. Byte n of a frame is byte n mod 8 of
beat n / 8 (``tdata[7:0]`` is the first byte of a beat), and every beat before
the last carries eight bytes. The stream passes from ``tx_client`` to
``tx_mac`` in the same cycle, with no register stage and no added stall, and
``tx_client_ready`` is ``tx_mac_ready``. The only change on the way is the
one-step rewrite below. ``tuser`` is read on the first beat of a frame only
and carries the frame ID (32 bits), the speculative flag, the two-step
request and, in the extended build, a trigger (see Latency histograms).

The first beat of a frame accepted by the MAC (``tx_mac.tvalid`` and
``tx_mac_ready`` both high, after a port reset or after a beat with ``tlast``)
is the start of frame (SOF). While ``PORT_CTRL.enable`` is 1 the SOF is
stamped with the port's local time in that cycle plus the port's egress
latency, which is the time of the first byte at the line. The stamp keeps
1/16 ns, truncated. It enters the log as a TX SOF event, or goes to the
port's two-step completion FIFO when ``tuser.two_step`` is set.

A port reset closes the stream at once: ``tx_mac.tvalid`` and
``tx_client_ready`` are low from the cycle ``port_rst_n[p]`` falls. The stream
opens again at the third rising edge of ``port_clk[p]`` after
``port_rst_n[p]`` rises, so the first handshake can be at the fourth. A frame
cut by a port reset is not resumed. The first beat the MAC accepts after the
reset is a SOF and is stamped like any other.

The core reset does not touch the stream. Frame boundaries are tracked
through it, so a frame that is in flight when the core reset ends is not taken
as a new SOF. The core reset clears ``PORT_CTRL.enable``, so no frame is
stamped or rewritten until the host enables the port again.

Decisions
~~~~~~~~~

``decision[p]`` is valid for one ``port_clk[p]`` cycle per decision, with
``is_abort`` (0 commit, 1 abort) and the frame ID. It has no ready. While
``PORT_CTRL.enable`` is 1 a decision is stamped the same way as a SOF, in the
cycle its ``valid`` is high. A decision in the SOF cycle of the next frame
gives two events with the same stamp, and the decision is ordered first. A
decision offered while the port is disabled or in reset is ignored.

One-step engine
~~~~~~~~~~~~~~~

In builds with the one-step engine, Sync messages of IEEE 1588 version 2 are
rewritten on their way to the MAC. The engine fills in the frame's own SOF
stamp (the predicted egress time, the same value a TX SOF event or two-step
capture of that frame carries) while the bytes pass. It adds no register
stage and no stall. Each rewritten byte depends only on the frame's earlier
bytes and on the beat that carries it, so a beat held by backpressure shows
the same rewritten bytes in every cycle it waits.

A frame is a Sync when it matches one of these two encapsulations. Offsets are
bytes from the start of the frame, multi-byte fields are big endian, and a
nibble is the low four bits of its byte.

=====================  ======================  ==============================
Field                  Ethernet II             IPv4 and UDP
=====================  ======================  ==============================
EtherType              12 = 0x88F7             12 = 0x0800
IPv4 version and IHL   none                    14 = 0x45
IPv4 protocol          none                    23 = 17
UDP destination port   none                    36 = 319
messageType nibble     14 = 0 (Sync)           42 = 0 (Sync)
versionPTP nibble      15 = 2                  43 = 2
twoStepFlag            bit 1 of byte 20        bit 1 of byte 48
correctionField        22 to 29                50 to 57
originTimestamp        48 to 57                76 to 85
UDP checksum           none                    40 to 41
=====================  ======================  ==============================

The engine rewrites only frames whose SOF was stamped while the port's local
time was valid (see Clocks and resets), that is, frames that started while
``PORT_CTRL.enable`` was 1 and after the port's time had been set since its
last reset or restart. In such a frame it writes these fields, and no others.

================  ===========================  =================================
Field             Written in                   Value
================  ===========================  =================================
originTimestamp   Syncs with twoStepFlag 0     the stamp's 48-bit seconds and
                                               its nanoseconds
correctionField   Syncs with twoStepFlag 0     the stamp's sub-nanosecond in
                                               2^-16 ns, which is the 1/16 ns
                                               nibble times 4,096 (0 to 0xF000)
UDP checksum      every UDP Sync               zero
================  ===========================  =================================

The old correctionField is replaced, not added to. The checksum is cleared
whatever twoStepFlag says, because the checksum passes before the flag does,
and zero means no checksum in IPv4.

Everything else passes unchanged: other EtherTypes, VLAN-tagged frames (0x8100
at byte 12), IPv4 with options (IHL other than 5), other protocols and ports,
other messageTypes and versions, and frames that started while the port was
disabled, during a core reset or before local time was valid. A two-step Sync
over UDP loses only its checksum. Whether a byte is rewritten depends only on
bytes that the frame has, so a frame that ends before its versionPTP byte is
no Sync and passes unchanged. A Sync that ends early is rewritten in the bytes
it has.

For example, a one-step Sync over Ethernet II with SOF stamp 1,700,000,000 s
123,456,789 ns and 5/16 ns leaves with bytes 22 to 29 set to
``00 00 00 00 00 00 50 00`` and bytes 48 to 57 set to
``00 00 65 53 F1 00 07 5B CD 15``.

The seconds are the full 48-bit PHC seconds of the stamp. They are right
across the port's 1,024 s wrap of its low seconds, across a second rollover
between the SOF and the field, and across a step, because the stamp is taken
once at the SOF and kept for the frame.

A Sync is either rewritten whole with the stamp of its own SOF or passed
unchanged, never partly rewritten. Whether it is rewritten is decided once,
in the cycle the MAC takes its SOF, and resets that come later do not change
it:

* The core reset does not touch the stream or the engine. A Sync whose SOF
  the MAC took before ``rst_n`` fell is rewritten whole, even when the reset
  falls or rises between its fields. A Sync whose SOF is taken while
  ``rst_n`` is low, or later while the port is still disabled, passes
  unchanged.
* A port reset cuts the frame in flight, as described under TX stream. The
  beats the MAC took before it are the start of the frame as it would have
  left whole, rewritten or unchanged, and the rest never follows. The MAC is
  reset with the port and must discard a frame that ends without tlast.

RX stream
~~~~~~~~~

The RX stream has no ready. ``rx_client`` repeats the beats of ``rx_mac`` in
the same cycle, with no register stage. In builds with RX stamping it adds
the stamp sideband (``stamp``), and without RX stamping the sideband is zero.
The first beat with ``tvalid`` after a beat with ``tlast`` is the SOF of a
received frame.

While ``PORT_CTRL.enable`` is 1 the SOF is stamped with the port's local time
in the cycle it arrives at ``rx_mac`` minus the ingress latency, which is the
time of the first byte at the line. The sideband is valid on the frame's last
beat only.

==============  ========  ==================================================
Field           Width     Meaning
==============  ========  ==================================================
``valid``       1         high with ``tvalid`` and ``tlast`` of a frame whose
                          SOF was stamped while local time was valid and
                          which has more than one beat, low on every other
                          beat
``locked``      1         the port was locked at the SOF
``epoch``       4         epoch of the stamp
``sec``         48        PHC seconds
``ns``          30        nanoseconds, 0 to 999,999,999
``subns``       4         1/16 ns, truncated
``sof_valid``   1         extended build: high with ``tvalid`` from the
                          second beat to the last of a frame whose last
                          beat carries ``valid`` (see Early RX stamp)
==============  ========  ==================================================

The other fields are defined only while ``valid`` is high. A frame of a
single beat (8 bytes at most, shorter than any Ethernet frame) ends in its
SOF cycle and has no sideband.

The RX stamp unit also looks for PTP event messages, in the same two
encapsulations as the one-step engine with messageType 0 to 3 (Sync,
Delay_Req, Pdelay_Req, Pdelay_Resp) and versionPTP 2. domainNumber is at byte
18 (Ethernet II) or 46 (UDP), and sequenceId at bytes 44 to 45 (Ethernet II) or
72 to 73 (UDP). Each such frame with a stamped SOF gives one RX PTP event with
the frame's SOF stamp, the lock flag, messageType, domainNumber and
sequenceId. The event is sent to the log as soon as sequenceId has arrived
(beat 5 or beat 9), not at the end of the frame, so a long frame does not hold
back the log. A frame that ends before the last byte of its sequenceId gives
no event.

The RX stream's watermark is local time minus the ingress latency while no
event is expected. From the SOF of a frame that may still give an event until
that event is sent, it stays at the frame's SOF stamp. It promises that no
later RX event of the stream has an earlier stamp.

The watermark follows local time also while local time is not valid. Local
time is cleared at the edge at which the writer stops, so the writer never
sees the cleared time (epoch 0, second 1023 once the ingress latency has
borrowed from zero) before its reset. From the end of the writer's reset
until local time is valid again, the watermark follows local time from zero
in epoch 0, as the stamps taken then do. A restart of the port's time logic
stops the writer in the same way, so after it the watermark also follows
the restarted time from zero.

While the port is locked the watermark never goes back, except on a PHC step,
which moves its epoch on by one and may take its time back by the step. An
unlocked port can also see it go back within an epoch, on a port-only step or
when a frame stamped before local time became valid sends its event after.
Both happen only while the port is not acquired, so the merger has excluded
it, and RX events stamped while local time is not valid are not covered by
the promise.

A frame reaches ``rx_client`` only whole, from its first beat, and the
sideband is valid only on the last beat of a frame whose SOF was stamped. The
RX stamp unit follows frame boundaries at ``rx_mac`` in every cycle, also
while the port is in reset, so that it can tell a first beat from the rest of
a frame whose start it did not pass. The same holds without RX stamping.

A port reset closes the stream at once: ``rx_client.tvalid`` is low from the
cycle ``port_rst_n[p]`` falls. Beats at ``rx_mac`` are dropped until the third
rising edge of ``port_clk[p]`` after ``port_rst_n[p]`` rises (a frame whose
first beat is taken at that edge passes). From then on a frame is passed if
its first beat, the first beat after a beat with tlast, arrives while the
stream is open. Any other frame is dropped up to and including its tlast.
Note that ``rx_mac`` is taken to be still inside a frame that it left without
tlast when the reset started. A MAC that abandons such a frame therefore
loses its next frame as well.

The core reset does not touch the stream, and frame boundaries are tracked
through it. It clears ``PORT_CTRL.enable`` at once, so frames whose SOF
arrives while ``rst_n`` is low or later, until the host enables the port
again, are not stamped. It also drops the stamp of the frame in flight. From
the second rising edge of ``port_clk[p]`` after ``rst_n`` falls that frame
gives no RX event, and its sideband is valid only if its last beat is taken
at the first or second edge. When the port and the core are reset together
(at power-up, for example) there is no frame boundary to follow, and beats
are dropped up to and including the first beat with tlast.

In this table the edges are the rising edges of ``port_clk[p]`` counted from
the one after ``port_rst_n[p]`` rises.

==========================================  ====================================
Frame at ``rx_mac``                         What ``rx_client`` shows
==========================================  ====================================
in flight when ``port_rst_n[p]`` falls      the beats taken before that cycle,
                                            no last beat and no sideband
starts at edge 1 or 2                       nothing
starts after a tlast, at edge 3 or later    the whole frame, stamped if enabled
running through the port reset              nothing after the reset
in flight when ``rst_n`` falls or rises     the whole frame, sideband only as
                                            stated above
starts while ``rst_n`` is low               the whole frame, no sideband
first after both resets together            nothing
==========================================  ====================================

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
that exact value for every frequency word, where adj is the word in force.

A new frequency word is reached in a ramp of steps. The word in force always
has the low 21 bits of the written word, and its bits from 21 up (bits 26:21,
taken as a signed number) move by one towards those of the written word at
every step, so each step changes the rate by 32 ppm, except that the first
also brings the new low bits. The first step takes effect within 100 core
cycles of the write, always the same number of cycles after a write made
while the rate unit is idle, and every further step 79 core cycles after
the one before. A ramp from 0 to 900 ppm (0x3840000), for example, has 28 steps and
ends about 6.2 us after the write, and one across the whole servo clamp
(1,800 ppm) has 57 steps and takes about 12.5 us. A new word or base written
during a ramp turns it from the word in force. A slew started during a ramp
leaves the next step in time and delays the ones after it by one
computation (79 core cycles). ``ADDEND_CUR`` reads the
addend of the word in force, and the rate unit busy bit of ``PHC_STATUS``
stays set until the ramp ends.

The ramp is there for the ports. A port takes a new trim only at its next
marker, so a rate change in one step would leave a port behind by the change
times up to two marker periods (1.2 ns for 900 ppm). During a ramp the rate
the ports are given runs about 1.5 marker periods ahead of the PHC, which is
how long a port takes to adopt it.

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

The request takes effect in the cycle after the access phase of the write
to STEP_SEC_HI or SET_SEC_HI. T is the PHC time of that cycle, the value that
belongs to the first rising edge after the one that completes the transfer,
in seconds and nanoseconds (the fraction dropped) plus 2,000 ns. A time
write subtracts the PHC time of that same cycle.

Only one step is pending at a time. A step or time write requested while one
is pending is refused and sets ``STATUS.STEP_REFUSED``. When requests meet in
one cycle, a step wins over a time write, which wins over a servo step, and
the others are refused. A step completes (``STATUS.STEP_DONE``) when T has
passed and every port that was included at the request, and still is, has
applied it. Ports that are not included are not waited for, so a port whose
clock stops during a step cannot hold it pending.

A slew adds an extra amount to the addend every cycle until a signed offset is
consumed. The extra is ``SLEW_RATE`` ppm (1 to 500 ppm) of the addend base at
its computation, truncated to 2^-32 ns, and a later write of the base leaves
it as it is. Time stays monotonic, and its rate excess never exceeds 500 ppm
of that base. With the base within its bounds the extra stays below 2^23.

A ``SLEW_OFFSET`` write takes effect in the cycle after its access phase. For
the same reason as the ramp, the ports are given the extra first, and time
takes exactly the ports' sequence of extras 256 core cycles later. With the
rate unit idle at the write, the ports get the extra 85 cycles after the
write. Time starts to advance by it at most 356 core cycles after a write
that finds the rate unit idle, and at most 435 after one that finds a
frequency job under way (a ramp step, a servo update, or the word computed
after a core reset). The order of slew and frequency jobs, and the
``FREQ_ADJ`` and base writes that restart a slew's computation and so delay
its extra further, are given under requests that meet (below).

The ports lose the extra again from the first cycle that starts with
floor(R / 256) at most the extra, where R is the remainder of the offset in
time and both are in 2^-32 ns. At that end of a slew time goes on until the
offset is consumed, the last extra in part, which takes at most 257 cycles
after the ports lost it.

Every ``SLEW_OFFSET`` write starts its slew at once, with the offset it writes
and the rate that ``SLEW_RATE`` holds at the write, so the new extra reaches
time within the bounds above. A write made before the ports have the new
extra restarts the computation, and the ports never get that extra. A write
in the first cycle in which they have it ends a slew of one cycle. A write
made while the ports have the old extra also ends the old slew. The ports
lose that extra from the cycle after the write takes effect, and time, which
follows them 256 cycles behind,
takes it for as many cycles as the ports had it, or until its offset is used
up. The new extra reaches the ports once it is computed, after the write, so
time never advances by two extras in one cycle. A write of zero ends the old
slew the same way, or cancels a computation under way, and starts none.

Nothing limits how often ``SLEW_OFFSET`` is written. Because the ports get a
new extra no earlier than 85 cycles after its write, up to three slews can be
ended within one 256-cycle lead, and time takes each of them for as many
cycles as the ports had it, in the order the ports had them. The slew active
bit of ``PHC_STATUS`` is set in the cycle after a write that starts a slew. It
is cleared once the last extra of every slew is in the addend pipeline, two
cycles before time advances by that extra.

Lock
~~~~

========================  ======================================================
Rule                      Value
========================  ======================================================
acquired                  port error under 100 ns, and the port's clock alive
                          (below) since its last full window
locked                    filtered error under 0.75 ns for 32 markers
loses lock                filtered error above 1.25 ns, or the port's clock
                          falters (below)
loses acquisition         a timeout (below), an error over 100 ns, a port
                          reset, or ``PORT_CTRL.enable`` at 0
marker period             256 MAC cycles
stamp accuracy target     1.5 ns from the true line time, after lock, while the
                          port's clock runs without pauses
PHC rate followed         \|PHC rate offset\| + 100 ppm up to 1,526 ppm
========================  ======================================================

The stamp units take the lock flag from the core. A loss of lock reaches
them at once, even while the port's clock is stopped, so every stamp taken
after it is marked unlocked, including those of the first cycles after a
stopped clock runs again. A new lock reaches them two to three port cycles
after the core sets it.

The ports follow the PHC rate through a trim of at most 1,526 ppm, which must
also cover their own oscillator (100 ppm). The register block therefore
bounds every register that sets the PHC rate, instead of the trim being
widened:

========================  ======================================================
Register                  Bound on written values
========================  ======================================================
``FREQ_ADJ``              +/-900 ppm
``SERVO_CLAMP``           900 ppm, which also bounds the servo's word
``SLEW_RATE``             500 ppm
addend base               10 ppm either side of nominal
========================  ======================================================

A write saturates the word it leaves, bytes kept under low strobes
included. A ``FREQ_ADJ`` write of 0x7FFFFFFF reads back as 0x03840000 and one
of 0x80000000 as 0xFC7C0000. The addend base saturates as one 40-bit value
when ``ADDEND_INT`` is written.

The ports feed forward the frequency word and the slew, but not the base, so
their own loop carries the base's offset. At any setting of these registers
the PHC runs at most about 1,410 ppm from its nominal rate, and a port whose
oscillator is 100 ppm the other way needs a trim of about 1,511 ppm. The last
15 ppm cover the loop's own error. Steps, time writes and servo steps move
the phase, not the rate. The steady rate bound and the trim therefore keep
every port inside its trim at any register setting, with one exception.
During a ramp the ports are given the ramp's lead on top of the word in
force. In the last three steps of a ramp of the frequency word to 900 ppm
either way, with the base at its bound and a 500 ppm slew in the same
direction, a port whose oscillator is 100 ppm the other way needs 1,551 to
1,615 ppm, for about 0.66 us. Its trim stays at the limit for that time, so
the port loses at most about 0.04 ns of phase, which its loop takes out
after the ramp.

A port is not made acquired while a step is pending, and an acquisition that
is under way when a step applies is restarted from the new PHC time and epoch.

A port loses acquisition and lock in the core cycle after
``PORT_CTRL.enable`` becomes 0, and stays out while it is 0, so the merger
excludes it and includes it again only after a fresh acquisition. The port's
local time keeps running on its last trim, but no acquisition or port-only
step is made for it, and a PHC step is neither sent to it nor waited for.
When enable becomes 1 again, acquisition restarts from the next marker
judged after the write. A port disabled before a PHC step is requested is
not sent it, stays in the old epoch and comes back through a port-only step.
A port disabled after the step words have reached it still applies the step
at its own T, and the core follows it as for an included port. If the next
PHC step is requested before that port has applied the previous one, the
port's time logic is restarted (below) and the port comes back from its
reset time through a port-only step. The same holds for a port that loses
acquisition on a large error while a step is outstanding at it. Because the core
reset clears ``PORT_CTRL.enable``, no port is acquired after a core reset
until the host enables it.

Clock-alive detection
~~~~~~~~~~~~~~~~~~~~~

Each port flips an alive bit every 4 MAC cycles (10.24 ns), and the core
sees each change one to three core cycles later, through a synchronizer.
The core counts the cycles since a port's last change and the changes in
windows of 64 core cycles. A window ends every 32 cycles, so consecutive
windows overlap by half. The windows run from the core reset and are the
same for every port. At the nominal clocks a window holds 17.4 changes.

=============================================  ================================
Condition                                      Outcome
=============================================  ================================
no change for 8 core cycles                    lock lost in the next cycle
window ends with 15 changes or fewer           lock lost in the next cycle
no change for B core cycles                    timed out in the next cycle
window ends with 12 changes or fewer           timed out in the next cycle
lag reaches min(B, 56) + 2 core cycles         timed out in the next cycle
no marker for 896 to 960 core cycles           timed out in the next cycle
=============================================  ================================

The lag is the time the port's clock has lost against its nominal rate,
counted in core cycles. It goes up by one every core cycle and down by 3.6864
(the nominal core cycles of 4 MAC cycles) at every change the core sees.
Every 64 core cycles it moves 1/16 cycle towards zero, so that a port up to
100 ppm off stays near zero, and a live port's lag stays within about 3
cycles either way. It starts from zero at the port's reset and again after
every timeout. A loss slower than about 0.1% (1/16 cycle in 64) is not
counted and is left to the loop.

B is ``TIMEOUT_BOUND`` held between 16 and 255: a written value under 16 (0
included) acts as 16, and one over 255 as 255. A window counts only if the
port was out of reset for all of it, so the first two window ends after a
port reset are never judged. A timed-out port loses acquisition and lock, is reported in
``PORT_STATUS`` and ``STATUS.PORT_TIMEOUT`` in the cycle it is timed out, and
stays timed out until it is acquired again. It cannot be acquired before a
window with 16 changes or more has ended with no lock loss since.

For a clock that stops, counted in core cycles from its last rising edge:

- the lock is lost within 11 cycles;
- the port is timed out no earlier than min(B, 12) - 2 cycles and no later
  than min(B + 3, 56) cycles, so with the reset value of 24 after 10 to 27
  cycles (28 to 75 ns), and with any bound within 56 cycles.

A clock that pauses briefly and often is timed out on its lag even when no
gap reaches B and every window count is healthy. For example, 70 MAC cycles
running and 25 ns stopped (88%) loses about 9 core cycles a pause and is
timed out at the third pause with the reset value of 24. Until it is timed
out, an included port's local time is at most min(B, 56) + 6 core cycles
behind the PHC, for any pattern of pauses.

A pause of 21 ns or more clears the lock within 11 cycles of its start. A
shorter pause is seen only at the port's next marker, as an error of the
pause's length. The loop takes that error out within about 100 us and
overshoots on the way, and the port can lose and regain lock meanwhile.
After a pause of d ns a stamp marked locked can be up to 1.5 ns + d from the
true line time in the first 10 us, and up to 1.5 ns + d / 2 until 100 us
after the pause. A pause longer than (B + 3) x 2.78 ns - 10.24 ns times the
port out. A clock that runs in bursts is judged on its changes per window,
which can differ by two from the share of time it runs, one for the phase of
the bursts and one for the synchronizer. One that runs under 63% of the time
over a window is timed out, and one that runs under 80% loses lock, while
one over 81% is never timed out and one over 98% never loses lock by the
count. For example, 8 cycles running and 25 ns stopped (45%) is timed out
within about 60 cycles of the first burst, once the bursts fill about half a
window.

While a stopped or pausing port is still included, release waits for it,
and it resumes 4 core cycles after the timeout. With egress plus the largest
ingress latency L (see the lossless envelope), a clock that stops costs the
running ports no event while L + (min(B + 3, 56) + 4) x 2.78 ns is at most
360 ns, and one that pauses, in bursts or otherwise, while
L + (min(B, 56) + 10) x 2.78 ns is. The 360 ns is what a 32-entry TX FIFO
with the three read-side records covers at the full event rate, less the
release overhead. With the reset value of 24 that is L up to 274 ns for a
stop and 265 ns for pauses, past the largest L the latency fields can give
(256 ns). With the largest B it is 193 ns and 184 ns. Past that, their
losses are counted in gap records like any other.

A port that is timed out while a step is outstanding at it (sent or being
sent, and not yet applied) is restarted: 6 to 7 windows after the timeout
its time logic is put in reset, as by a port reset, until its alive bit
changes again. Its local time then starts again from zero when its clock
runs, and the port is acquired through a port-only step. Its event writer
is stopped with the counter (see Resets), but its TX and RX streams, stamp
units and settings are not touched. A port whose clock stops with no step
outstanding keeps its time logic and is acquired again from its next marker.
A port whose markers come without the first-marker flag after the core has
seen it in reset (a reset that fell and rose while its clock was stopped) is
restarted the same way, 6 to 7 windows after the first such marker.

A large error is removed by a port-only step applied 2,000 ns after the marker
that measured it. ``PORT_PHASE_ERR`` is the filtered error, a signed 24-bit
value in units of 2^-16 ns, sign-extended to 32 bits.

Servo operation
---------------

The servo disciplines the PHC frequency from offset samples. A sample X is
the PHC time minus the reference time, signed, in units of 2^-8 ns. With
``SERVO_CTRL.source`` 0 the samples come from the reference input (next
section). With ``source`` 1 every write of ``SERVO_OFFSET`` is one sample,
sign-extended. With source 0 a ``SERVO_OFFSET`` write feeds nothing, and with
source 1 reference pulses feed nothing (``REF_OFFSET`` still shows them). For
every sample the servo either requests a step or runs one update of a PI
loop, and the frequency word it computes is written into the PHC through
the same path as a ``FREQ_ADJ`` write. While the servo is enabled,
``FREQ_ADJ`` writes are stored but not applied.

Loop equations
~~~~~~~~~~~~~~

The loop works in exact integer arithmetic on the quantities below. Internal
values are in units of 2^-16 of a frequency LSB, that is 2^-32 ppm.

=========  ===================================================================
Symbol     Meaning
=========  ===================================================================
X          sample offset, 40 bits signed, 2^-8 ns
Xs         X saturated to 32 bits signed (what ``SERVO_LAST_OFFSET`` reads)
Kp         ``SERVO_KP``, unsigned, 2^-12 frequency LSB per offset LSB
Ki         ``SERVO_KI``, unsigned, 2^-16 frequency LSB per offset LSB
C          ``SERVO_CLAMP`` x 2^16
I          integrator, kept between updates, within [-C, C]
A          holdover average, kept between updates
F          frequency word in force, signed 2^-16 ppm (``SERVO_FREQ``)
=========  ===================================================================

With sat(v) = min(max(v, -C), C), one update is:

.. code-block:: text

   p  = Kp * Xs * 16
   i  = Ki * Xs
   I1 = sat(I - i)
   V  = I1 - p
   O  = sat(V)
   F  = floor((O + 2^15) / 2^16)
   I  = I1 if -C <= V <= C, otherwise I is left unchanged

The clamp is applied to the integrator first and then to the output, and the
integrator moves only while the output is not clamped (anti-windup). F is
rounded once, at the end, so the integrator keeps 16 fraction bits. A
positive offset (PHC ahead) lowers F. F is always within +/-``SERVO_CLAMP``.

While the servo is locked it also keeps the average A of the output. The
update that makes the servo locked sets A = O, and every later update made in
locked, including one that leaves it, sets A = A + floor((O - A) / 16). In
holdover the PHC gets F = floor((A + 2^15) / 2^16).

Gains and defaults
~~~~~~~~~~~~~~~~~~

With a sample period T, one frequency LSB moves the PHC by
T x 2^-16 x 10^-6 per sample. A loop with normalized gains kp and ki (the
fraction of an offset that the proportional term removes in one sample, and
the fraction that the integrator adds per sample) therefore needs
``SERVO_KP`` = kp x 2^20 x 10^6 / T(ns) and ``SERVO_KI`` = ki x 2^24 x
10^6 / T(ns). For the 100 us reference, kp = 0.3 and ki = 0.05 give the
values below. They are chosen to settle from a 50 ppm error in about 20
samples, well inside the 32 of the target, while the proportional term passes
only 0.3 of the reference jitter and capture quantization to the PHC.

=====================  ==============  ========================================
Register               Value           Meaning
=====================  ==============  ========================================
``SERVO_KP``           0x300000        kp = 0.3
``SERVO_KI``           0x800000        ki = 0.05
``SERVO_STEP_TH``      50              step beyond 50 ns
``SERVO_CLAMP``        6553600         100 ppm
``SERVO_LOCK_TH``      2048            8 ns
``SERVO_LOCK_COUNT``   8               samples
``REF_PERIOD``         100000          100 us
``REF_WINDOW``         100             ns
``REF_MIN_WIDTH``      100             ns
``REF_DISCARD_LIMIT``  4               discards
=====================  ==============  ========================================

The step threshold sits just above the offsets that the loop pulls in
without reaching its clamp. With kp = 0.3 the proportional term alone asks for
the 100 ppm clamp at about 33 ns, and the clamp moves the PHC by only 10 ns a
sample at 100 us, so a 500 ns start offset left to the loop would take about
50 samples. With the threshold at 50 ns every larger start offset is stepped
out by the first sample, and a smaller one is pulled in without the clamp,
both well inside the 32 samples of the target. A locked loop holds the offset
under 4 ns, far below the threshold.

At another period the lock threshold should be scaled with T like the gains
(``SERVO_LOCK_TH`` = 8 ns x T / 100 us). The offsets of a loop pulling in a
frequency error grow with T, so an unscaled 8 ns threshold at a 64 us period
can pass eight samples of the pull-in and declare lock with the PHC still
about 4.5 ns off.

The largest gains the registers hold are kp = 1.6 and ki = 0.1 at 100 us.
At a 10 us period ki is limited to 0.01.

States
~~~~~~

============  ==================================================================
State         Behaviour
============  ==================================================================
free-run (0)  ``SERVO_CTRL.enable`` is 0. The PHC runs on the host's
              ``FREQ_ADJ`` word and samples are ignored.
acquire (1)   Every sample steps or updates the loop. The lock count runs.
locked (2)    Every sample steps or updates the loop, and the average runs.
holdover (3)  The PHC runs on the average. Samples are ignored.
============  ==================================================================

======================  ============  =========================================
From                    To            When
======================  ============  =========================================
any                     free-run      ``enable`` is cleared
free-run                acquire       ``enable`` is set
acquire                 locked        the lock count reaches
                                      ``SERVO_LOCK_COUNT``
locked                  acquire       a step is requested, or \|Xs\| >
                                      4 x ``SERVO_LOCK_TH``
locked                  holdover      the reference unit reports the reference
                                      lost while ``source`` is 0
holdover                acquire       the reference is no longer lost, or
                                      ``source`` is 1
======================  ============  =========================================

The lock count is cleared on entry to acquire. An update in acquire with
\|Xs\| <= ``SERVO_LOCK_TH`` adds one (saturating at 255), and one with a
larger offset clears it. The servo becomes locked in the update that brings
the count to ``SERVO_LOCK_COUNT`` (a count of 0 acts as 1). The state test of
a locked update uses the offset of that same update, after the loop has run.

Entering acquire from free-run sets I = sat(``FREQ_ADJ`` x 2^16), so the loop
starts from the host's word, and the word in force does not change until the
first update. Entering acquire from holdover sets I = A. Entering holdover
writes the average word to the PHC. Clearing ``enable`` writes the host's
``FREQ_ADJ`` word back to the PHC. ``STATUS.SERVO_STATE`` is set on every
change of state. After reset the servo is in free-run with I, A and the lock
count at 0.

Steps
~~~~~

In acquire and locked, a sample with \|X\| > ``SERVO_STEP_TH`` x 256 requests
a scheduled step of minus X, rounded to the nearest ns (a half ns rounds away
from zero), instead of an update. ``SERVO_STEP_TH`` = 0 turns steps off. The
step has seconds -1 and nanoseconds 10^9 - m for a positive X and seconds 0
and nanoseconds m for a negative one, where m = floor((\|X\| + 128) / 256). The
samples the servo can receive are below 0.5 s, so m is below 10^9. A step
leaves I, A and F as they are, clears the lock count and puts the servo in
acquire. ``SERVO_LAST_OFFSET`` shows the sample that caused it. When the PHC
refuses the step because another is pending, ``STATUS.STEP_REFUSED`` is set
and the servo takes the next sample normally.

Timing
~~~~~~

An update writes its word to the PHC (the ``freq_load`` of ``FREQ_ADJ``) at
most 100 core cycles after the sample, and the PHC ramps to it as to a
``FREQ_ADJ`` write.
A step request leaves at most 10 core cycles after the sample. A sample is
ignored when it arrives while the previous sample is still being processed,
while any step is pending in the PHC, in free-run and in holdover. The host
must therefore space ``SERVO_OFFSET`` writes by at least 100 core cycles.
A ``SERVO_OFFSET`` write whose access phase ends 5 or more core cycles after
that of the write that sets ``SERVO_CTRL.enable`` can be taken, and an earlier
one is ignored, so a driver that enables the servo and writes its first
sample right after loses that sample. An ignored sample changes nothing in
the servo, so ``SERVO_LAST_OFFSET`` keeps the last sample that stepped or
updated the loop. The reference unit's ``REF_OFFSET`` shows every valid
pulse, taken or not.

Reference input and periodic output
-----------------------------------

The reference input ``ref_in`` is asynchronous. It passes through a two-flop
synchronizer, and the unit captures the PHC time (nanoseconds and the top 8
fraction bits) of the cycle in which the synchronized input is first seen
high, less 2.5 nominal core cycles (1,778 in units of 2^-8 ns, 6.945 ns). That
is the mean delay from the pin to the PHC value taken. The capture is
quantized to one core cycle, uniformly within +/-1.39 ns, because nothing is
interpolated.

The PHC time of a cycle is the value the PHC register holds during that
cycle, and it belongs to the rising edge of ``clk`` that ends the cycle. The
stamps follow the same rule, and so does ``TIME_NS``. Its read data is taken
in the setup phase, so a read returns the PHC time of the edge that ends the
setup phase (the edge at which ``penable`` rises), one edge before the one
that completes the transfer. For example, when ``ref_in`` rises half a cycle
before a rising edge of ``clk``, the first flop takes it at that edge and the
second at the next, and the synchronized input is first seen high in the
cycle that follows. The PHC time of that cycle belongs to the edge that ends
it, 2.5 cycles after the true edge, which is the delay the capture takes off.

Expected edges
~~~~~~~~~~~~~~

The reference is expected at whole multiples of ``REF_PERIOD`` after every
second boundary of the PHC: at n x ``REF_PERIOD`` ns for every n >= 0 with
n x ``REF_PERIOD`` < 10^9. ``REF_PERIOD`` must divide 10^9 (10 us, 64 us,
100 us, 1 ms and 1 s all do). A reference traceable to GNSS time puts its
edges on the second, and only a period that divides the second keeps every
edge at the same phase from one second to the next, so that is the only kind
of reference the unit can judge. With any other period the expected edges
still restart at every second boundary and the last interval of each second
is shorter than the period, so captures, windows and missing pulses in that
interval are judged against the wrong edge.

The offset of an edge is its capture minus the nearest expected edge. With E
the last expected edge at or before the capture cycle, P the period in 2^-8 ns
and D the capture minus E:

.. code-block:: text

   X = D                    if D < P / 2
   X = D - P                otherwise

D can be slightly negative when the edge came just before E. ``REF_OFFSET``
reads floor(X / 256), the offset in whole ns.

The unit follows the expected edges as the PHC runs. After every step of the
PHC (the epoch changes), after a change of ``REF_PERIOD`` and after
``REF_CTRL`` bit 0 is set, it finds them again by counting from the start of
the current second, one period per core cycle. Edges seen while it does so
are ignored. That takes up to 10^9 / ``REF_PERIOD`` core cycles (28 us at
100 us).

Pulses
~~~~~~

A pulse is valid when the synchronized input stays high for n core cycles,
counting the first, where n is the smallest number >= 1 with
11 n >= 4 x ``REF_MIN_WIDTH``. The width is thus counted at 2.75 ns a cycle,
just under the nominal 2.778 ns, which keeps the threshold a shift.
Counting the first high cycle as cycle 1, the sample reaches the servo in
cycle max(n, 4) + 2 of the pulse. A pulse whose epoch changes before it is
valid is dropped without a status.

How a pulse is taken depends on the servo's state. The window is judged in
whole nanoseconds on Xn = floor(X / 256), the value ``REF_OFFSET`` shows, with
W = ``REF_WINDOW``.

- In free-run and acquire, and for the first valid pulse after a change of
  ``REF_PERIOD``, every valid pulse gives a sample, with the offset to the
  nearest expected edge. A short pulse is ignored.
- In locked and holdover the window applies. A valid pulse with
  -W <= Xn <= W gives a sample. A pulse shorter than the minimum width, and
  a valid pulse with Xn < -W, are glitches. A valid pulse with Xn > W is late
  and is ignored, because its expected edge will be reported missing.
- In locked and holdover, an expected edge E is missing when no valid pulse
  with -W <= Xn <= W has been nearest to it. This is found, and reported,
  when the PHC reaches the expected edge after E. A pulse serves E only if
  it becomes valid before then.

A short pulse never serves an expected edge. A short pulse at an expected
edge in locked or holdover is therefore a glitch when it ends and a missing
pulse when the PHC reaches the following edge, which makes two discards. The
servo got no sample for that edge, and the missing count says so. A short
pulse between expected edges is only a glitch.

Every valid pulse, whether it gave a sample or not, sets ``REF_OFFSET``.

Discards and lost reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A glitch sets ``STATUS.REF_GLITCH`` and a missing pulse sets
``STATUS.REF_MISSING``. Both are discards. When ``REF_DISCARD_LIMIT``
discards come in a row, with no sample between them, the reference is lost
and the servo goes to holdover. A limit of 0 never reports the reference lost.

A lost reference returns when a valid pulse is followed by
``REF_DISCARD_LIMIT`` more in a row at the right spacing (four pulses for a
limit of 3), each one with its nearest expected edge the one after the
previous pulse's and with its Xn within W of the previous pulse's Xn. The
offsets themselves may be outside the window, so a reference that has moved
(after a host step, for example) brings the servo back to acquire,
where the next valid pulse is taken to the nearest expected edge and the
servo steps to it. The discard count and the lost state are cleared while
the servo is in free-run or acquire and while the reference is disabled.

A change of ``REF_PERIOD`` while the servo is locked is taken as follows. The
expected edges are found again for the new period, and the first valid pulse
after that gives a sample without the window check. When the offset against
the new edges is small the servo stays locked. Otherwise it leaves lock by
the offset rule, or steps. Missing pulses are not reported until that first
pulse has been taken.

While ``REF_CTRL`` bit 0 is 0 the input is ignored, no samples are sent and
no discards are reported. The servo then keeps its state and word.

Periodic output
~~~~~~~~~~~~~~~

``pps_out`` is driven from a register. It rises at the first rising edge of
``clk`` whose PHC time is at or past a rise time, and falls at the first edge
at or past the rise time plus ``OUT_WIDTH``. Because the PHC time of a cycle
belongs to the edge that ends it, ``pps_out`` is high from the cycle after the
first cycle whose PHC time reaches the rise time. The rise times are
``OUT_START_NS`` + k x ``OUT_PERIOD`` ns into every second, for k >= 0, below
10^9. With ``OUT_PERIOD`` 0 there is one rise per second. When the next rise
comes before the fall, the output stays high. A pulse lasts at least two core
cycles, because the cycle after a rise is spent moving the rise and fall times
on.

``OUT_PERIOD`` and ``OUT_WIDTH`` are read at each rise, for the next rise and
for that pulse's fall, and ``OUT_START_NS`` is read at each second boundary. A
write therefore takes effect at a period boundary and never shortens or splits
a pulse in progress. While ``REF_CTRL`` bit 1 is 0 the output is held low and
the rise and fall times are still followed, so an enable in the middle of a
pulse shows the rest of that pulse. After a PHC step the output goes low and
the rise times are found again from the start of the second, using
``OUT_START_NS`` and ``OUT_PERIOD`` as they are at the step, one period per
core cycle, and the output resumes at the next rise after that.

For example, ``OUT_START_NS`` 0, ``OUT_PERIOD`` 0 and ``OUT_WIDTH``
100,000,000 give a 100 ms pulse at every second of PHC time, and
``OUT_START_NS`` 250, ``OUT_PERIOD`` 500,000 and ``OUT_WIDTH`` 1,000 give a
1 us pulse every 500 us, 250 ns after each multiple of 500 us.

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
lowest time it can still produce, when it has been idle for 2 MAC cycles and
its FIFO holds no event as seen by the writer.

Two-step TX SOF events (``tuser.two_step``) do not enter the log. They go to
the port's two-step completion FIFO, read over APB.

A record's unlocked flag is set when its port was not locked at the capture,
and also when the record is released while the port time core reports the
port unlocked. The merger takes that report as ``port_locked``, one bit per
port in the core clock, which the port time core clears at once when its
clock-alive detector sees a shortfall. The flag is decided in the cycle of
release, and outside a pending step a record reaches the log buffer within
64 core cycles of its release. So every record of port p written to the log
while ``port_locked[p]`` has been low for the last 64 core cycles is marked
unlocked, and a record written while it has been high for that long carries
its own lock flag. Exclusion and inclusion records of the port are marked the
same way.

The merger takes the state of each port from the port time core:

=====================  ====  =====  =========================================
Merger input           Dir   Clock  Description
=====================  ====  =====  =========================================
``port_locked[p]``     in    core   port p locked
``port_acquired[p]``   in    core   port p acquired
``port_timeout[p]``    in    core   port p timed out (clock-alive detector)
``port_in_reset[p]``   in    core   port p in reset
=====================  ====  =====  =========================================

Event FIFO entries
~~~~~~~~~~~~~~~~~~

The entries are not visible at the ports, but their format sets the FIFO
depths and the loss behaviour. Every entry is 87 bits: a 2-bit tag, the
whole 48-bit capture and a 37-bit payload. Each stream's FIFO has 32 entries
in register files of its own, and each stream has its own Gray-coded read
and write pointers, which only the core reset clears.

===  ========  ===============================================================
Tag  Entry     Body
===  ========  ===============================================================
0    event     the capture (epoch, 10-bit seconds, ns, sub-ns) in bits 84:37
               and the payload in bits 36:0: kind, locked, speculative,
               two-step and frame ID for TX, or locked, messageType,
               domainNumber and sequenceId for RX, in the low bits
1    mark      the stream's frontier as the capture, written as a watermark
2    loss      number of events dropped at the writer in the low 16 bits of
               the capture, saturating
3    restart   a mark that is the first entry of a stream after a writer
               reset
===  ========  ===============================================================

A write pointer moves to the read side only in the port cycle after its
entry is written, so the read side never reads a row in the cycle that
writes it.

Writer
^^^^^^

Each stream has a write port of its own, which takes one entry per port
cycle, so a TX entry and an RX entry can be written in the same cycle. The
writer serves each stream in this order:

1. the restart, or for TX the held TX event;
2. a new event;
3. a loss entry;
4. a watermark.

A decision and a SOF offered in one cycle carry the same stamp. The writer
writes the decision at once and holds the SOF for the next cycle. For
example, a decision in the SOF cycle of the next frame with an RX event in
the same cycle is written as the decision and the RX event in that cycle
and the SOF one cycle later. A decision in the SOF cycle followed by a
decision in each of the next three cycles is written as the five TX events
in five cycles.

A TX event is dropped and counted when the held TX event is still there
after the cycle's write, and the second event of a cycle also when the first
could not be written in that cycle. An event is also dropped and counted
when its stream's FIFO is full as the writer sees it, and when the port is
in reset or its writer is stopped by a restart of the port's time logic.
The held TX event was taken before the reset, so it is still written ahead
of its stream's restart, during the reset or, if the FIFO is full until
then, after it. Two-step captures are dropped without a count. No event is
lost while the FIFO has room and a stream's events arrive at the line rate
(a SOF and a decision per frame of 10.5 port cycles, and an RX event per
frame at most).

The first entry of each stream after a reset is its restart, with the
stream's frontier, written as soon as its FIFO has room. Events of the
stream that arrive before it is written are counted as lost, as the reader
would count them, since the port is closed until the restart is read.

A stream writes a watermark after 2 port cycles with no event and no write
of its own, when no TX event is held (for the TX stream), no loss count is
pending, and its FIFO, as the writer sees it, holds nothing but marks
written since the last event or loss entry, and at most two of them. The
writer sees the FIFO level through the synchronized read pointer, so reads
reach it about 8 port cycles late. The reader takes a mark as soon as it
reads it, so an idle stream writes a watermark every 2 to 3 port cycles and
at most three marks are unread. The writer does not compare the frontier
with the last written time. A mark below the stream's next possible time is
read but not used (see Reader).

Reader
^^^^^^

The port's two streams also share one read port, which returns a row in the
core cycle after its request, and one reader keeps both stream heads and the
pre-merge. Each core cycle the reader uses the entry on the read data, if
any: a mark moves the stream's next possible time, a restart clears it, a
loss entry is counted, and an event moves into the stream's head once the
head is free.
It then requests the next row of the stream whose head will be empty (the
two streams take turns when both are), or else of the stream that the
pre-merge takes next. A stream whose head is taken in every cycle is
therefore refilled in every cycle. The release model of ``make model``
checks order, exactly-once delivery and deadlock with this shared read port
and either request rule. A stream's watermark takes effect when the reader
reads it, a cycle or more after it is in the FIFO.

A mark whose time is below the stream's next possible time is read but not
used, so that a stream's next possible time never goes back while its port
is open. A restart waits in its FIFO while the port is open. Once the port is
closed the restart is read, and it clears the stream's next possible time
without giving it a value. A stream that restarts counts local time from
zero (epoch 0 and second 0, or second 1,023 for the RX stream once the
ingress latency has borrowed from zero) until a step makes its time valid,
and such a time cannot be compared with PHC time. The next possible time is
also cleared whenever the port is closed and not acquired, because the port
may have missed steps or been stopped for longer than the order of two times
can tell.

While it is cleared, every entry of a live epoch that the reader uses moves
the stream's time whatever the two times compare as, but that time is not
yet the stream's next possible time. It becomes so with the first such entry
that the reader uses while the port is acquired. After a restart the entry
must also come after the reader has seen the stream's FIFO empty while the
port was acquired, because entries written before the port-only step carry
local time. A port is acquired only on a marker sent once its time is
valid, and that marker reaches the merger several cycles later than an
entry written before then reaches the FIFO. For example, a port reset with
the PHC in epoch 8 leaves the restart's time in epoch 0 and the port's later
watermarks in epoch 8, eight epochs apart, where the order of two times is
not defined. The restart clears the RX stream's time, the first watermark
read after the port is acquired and its FIFO was seen empty sets it, and
later watermarks are compared with that one.

An event of a live epoch that the reader reads while its port is excluded,
acquired and not waiting for a step, and while a stream of the port has no
next possible time or has just got one, waits in its FIFO instead of being
dropped (after a restart, once its stream's FIFO has been seen empty). It is
used once the port is included, so an event stamped after the acquisition
is logged, and it is dropped and counted if the port is still excluded when
both streams have their time.

While a port drains after its exclusion, a stream counts as undrained until
its head and its FIFO are seen empty together for the first time. A port
closed because it lost acquisition or was disabled keeps its streams
undrained for at least the first 32 core cycles of the drain, even while
they are empty, because the port still stamps events for up to 32.5 ns
after the close and they reach its FIFOs a few cycles later. The two
undrained streams are merged as in an open port, with an empty head standing
for the stream's next possible time, so an entry still on its way from the
register file is never passed by a later entry of the other stream. Once a
stream has drained, entries that still reach it drain without holding
anything back.

Exclusion and inclusion
~~~~~~~~~~~~~~~~~~~~~~~

The two streams of a port are excluded and included together, and
``STREAM_INCL`` shows both bits of a port alike. In a build without RX
stamping the RX bits of ``STREAM_INCL`` and ``PORT_STATUS`` bit 5 read 0.
A port is excluded when the clock-alive detector times it out, when it is in
reset, and when it is no longer acquired or has been disabled.

Exclusion closes both streams at once. The entries already in the two FIFOs
are released in order with the other ports. Each stream's watermark keeps
holding back release until the stream has drained, and no longer, so a port
whose clock has stopped holds back nobody once its queued entries are out.
For example, port 1 closes while its TX SOF at 1.300030075 s waits in its TX
head behind its RX watermark, and port 0 has a record at 1.300030076 s that
only port 1 holds back. Port 0's record is released after the SOF. Then one
exclusion record is written. It carries the port's last watermark (the lower
of the two streams' last watermarks). When the last released record is later,
it carries the epoch and time of the last record written to the log instead,
as an inclusion record does. Entries still arriving after
the exclusion record, and every event of an excluded port, are counted as
lost. A port that keeps writing after it is closed (a disabled port, say) is
drained for at most 256 core cycles before its exclusion record.

A port is included again only on an acquisition that starts after its
exclusion. The merger waits for the port's acquired flag to be low at least
once after the exclusion, so a flag that stayed set through a timeout or a
disable does not count. Each of its streams must also have a next possible
time set since the port was acquired (see Reader), and no step may be
pending. From then on its watermark holds back release.
Sixteen core cycles later its inclusion record is put in line at the time of
the last released record, and it is written once the port's watermark has
passed that time. When the last released record is no longer compared (see
Ordering rules), the record is put in line at the port's own watermark. It
carries the epoch and time of the last record written to the log before it,
with all 48 bits of seconds, however many steps the PHC has made since. That is the last released record unless that record was
lost. Events of the port below the last released record are counted as lost.
A port whose acquisition ends before its inclusion record is put in line goes
back to excluded without a record.

Exclusion and inclusion records name the port, with the stream bit of the
payload 0.

Ordering rules
~~~~~~~~~~~~~~

The rules below settle the cases where ports, steps and exclusions meet.
They were checked on the Murphi models of the log (``make model``), except
the age of the last released record, which the models leave out.

- Records of one port with equal (epoch, time) leave TX first. Records of
  different ports with equal (epoch, time) leave in an order that is not
  specified. The lower port goes first when both are waiting, but a record
  that becomes a port's head in the cycle an equal record of a higher port
  is released follows it.
- A record is compared with others on its epoch modulo 16, the parity of its
  seconds and its time within the second. This is exact for records less
  than 8 epochs and, within an epoch, less than one second apart. Events
  of a dead epoch (see Dead epochs) are dropped before they are compared,
  and so is every record below the last released record.
- The last released record is compared only while it is recent. Once the
  PHC has passed a second boundary or a step since it was released, and
  512 core cycles have gone by, it is no longer compared with anything
  until the next record is released. No record below it can arrive by then,
  because an included port never writes below a released record and a
  closing port drains within 256 core cycles. However long the log stays
  idle, and across any number of steps, no live event is therefore judged
  below the last released record.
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

Dead epochs
~~~~~~~~~~~

An epoch is live at the merger when it is the current epoch, the previous
one or, while a step is pending, the next one. Any other epoch is dead. A
stream entry of a dead epoch is handled as follows:

=====================  ======================================================
Entry                  Outcome
=====================  ======================================================
event                  dropped when the reader uses it, once the stream head
                       is free, and counted in a gap record (a two-step
                       capture is not counted)
mark                   read, but not used as a watermark
restart                read while the port is closed, and clears the stream's
                       next possible time whatever its epoch
=====================  ======================================================

A stream's watermark therefore never takes a dead epoch. It keeps its last
value from a live epoch until a live mark or event arrives, so an entry of
a dead epoch neither holds release back nor lets it pass a record that is
still queued. Every entry carries its own epoch. A head that was live when it was read
and whose epoch dies while it waits (a second step completes) is dropped and
counted in the same way, and the watermark keeps the head's time or moves to
the stream's newest live entry.

While a port is open, its entries were written while it was included, and
an included port applies every step. Steps are at least 2,000 ns apart, and
a port drains for at most 256 core cycles after it is closed, so an open
port reads entries at most one epoch behind, or two while it drains. A
port's own entries 8 or more epochs behind, whose epoch modulo 16 would
compare as later, reach the merger only while the port is closed, where
every event is dropped and counted whatever its epoch. An entry that reaches
an open stream with a dead epoch anyway (a port stamping in a wrong epoch)
is dropped as above. Only an entry 15 to 17 epochs behind, which is equal to
a live epoch modulo 16, cannot be told apart from a live one.

Gap records
~~~~~~~~~~~

Every lost event, whether dropped at a full event FIFO, found late or
excluded at the merger, or not written because the log buffer was full, is
counted. Only events are counted. Exclusion and inclusion records are never
dropped for their epoch or time, and one that finds the log buffer full is
dropped without a count. Before the next record after a loss, one gap record
is written with the count of lost events in its payload. A gap record carries the epoch and
time of the last record written, so it never moves log time. Every captured
event therefore appears in the log exactly once or is counted in exactly one
gap record.

A gap record goes out before the next record, so while records flow it
follows its losses within a few cycles. When no record follows, the gap
record is written once the losses have waited 16 core cycles. Counting from
the first core cycle in which the merger's loss count (``lost_count``, read
as LOST_COUNT) includes a loss that no gap record has reported yet, the gap
record reporting it is handed to the log buffer (``log_rec.valid``) no more
than 17 core cycles later, provided the log buffer has had room
(``log_ready`` high) in every one of those cycles. For example, an event
dropped at an excluded port while nothing else is released is counted in
cycle n and reaches the log buffer in a gap record in cycle n + 17 at the
latest. A full log buffer delays the gap record until it has room again, and
losses counted meanwhile join the same gap record.

Two-step captures never enter the log, so one that is dropped (at a full
event FIFO, from a port that is not included, or below the last released
record) is not counted in a gap record either. It simply does not reach the
completion FIFO.

Lossless envelope
~~~~~~~~~~~~~~~~~

No event is lost while all of the following hold:

- egress latency plus the largest ingress latency is at most 160 ns;
- at most one RX frame in four is a PTP event message;
- the host ring has room and the AXI write latency is at most 2 us with up to
  30% of cycles stalled.

A TX event waits in its FIFO for the egress latency plus the largest
ingress latency plus the release overhead. The overhead has two parts. The
first is the age of the frontier that lets the event go. An idle RX stream
writes a watermark every 2 port cycles (5.1 ns), in the cycle it is decided.
Its write pointer moves to the read side a port cycle later and takes two to
three core cycles to cross, and the row read, the reader, the frontier
register and the eligibility register add four core cycles, so the frontier
is at most about 30 ns old. The second part is the wait for the release
itself. The release serves one record per core cycle, the four ports bring
0.83 per cycle at full load, and a record queues behind the records of the
other ports that the same frontier lets go. With four ports of minimum-size
frames, every frame decided, the overhead is about 45 ns on average and up
to about 90 ns.

At the edge of the envelope a TX event therefore waits up to
160 + 90 = 250 ns. A port of minimum-size frames (84 bytes on the line,
26.88 ns) gives a SOF and one decision per frame. The calculation assumes
that a port's decisions keep the frame spacing over any 250 ns, one per
26.88 ns on average, even though each decision follows its SOF after a delay
that varies from frame to frame. Then 2 x 250 / 26.88 = 18.6 entries arrive
while the oldest waits. Three of them are held on the read side (the stream
head, the port's successor slot and its head in the release matrix), and
the 32-entry TX FIFO holds the rest, 15.6 entries. The writer sees reads
about 20 ns late, which takes 1.5 more entries, so at the edge of the
envelope the TX FIFO still has about 15 entries spare. That spare also covers
a window that holds more decisions than frames, and a port whose clock stops
(see Clock-alive detection).

RX PTP events at one frame in four give 250 / (4 x 26.88) = 2.3 entries. A
watermark is never written while an RX event is unread, so they share the
32-entry RX FIFO only with the marks written before the first of them. Four
ports at that load give 0.93 records per core cycle, below the release rate
of one per cycle.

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

Exclusion reasons are 1 (clock-alive timeout), 2 (port reset) and 3 (the port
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
failed write-back halts the channel like a failed data burst. No buffer
space is freed while the channel is halted. A full ring stalls the engine. The log buffer then fills,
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
failing burst's address and response, sets ``STATUS.DMA_ERROR`` and collects
the responses of the bursts still outstanding. ``RING_WRPTR`` stays where it
was when the response arrived. A write of ``DMA_CTRL.RESTART`` sends the
write-back again if it failed, and resends every data burst from
``RING_WRPTR`` on with the same bytes, also those already answered OKAY. No
log data is lost.

Interrupt moderation raises ``STATUS.DMA_IRQ`` when the written-back pointer
has advanced by at least ``MOD_COUNT`` x 8 bytes since the last interrupt, or
``MOD_TIMER`` core cycles after the first write-back not yet signalled. A
zero value turns that trigger off.

Latency histograms
------------------

The extended build measures tick-to-trade latency on every port: the time
from the first byte of a received frame at the RX line to the first byte of
the order it caused at the TX line. The order engine takes the SOF stamp of
the trigger frame from the RX sideband, hands it back on the first beat of
the order, and the TX stamp unit subtracts it from the order's own SOF stamp.
The difference is a sample. Samples cross into the core through a small
crossing per port, and the histogram unit bins them into one of two banks.
The host reads the frozen bank while samples go on into the active one, and
swaps the banks when it wants a new interval. Other builds have none of
this: ``tuser.trigger`` is ignored, ``sof_valid`` is low and the addresses
of the histogram registers are unmapped.

Early RX stamp
~~~~~~~~~~~~~~

An order is often sent before its trigger frame has ended, so the SOF stamp
is also presented early. ``rx_client.stamp.sof_valid`` is high with
``tvalid`` on every beat of a frame from its second beat to its last, when
that frame's last beat would carry ``valid`` (its SOF was stamped while local
time was valid). The stamp fields then hold the frame's SOF stamp, the same
on every one of those beats and on the last beat. A frame of one beat has no
early stamp either. For example, a 64-byte frame of eight beats shows
``sof_valid`` on beats 1 to 7 and ``valid`` on beat 7.

Trigger
~~~~~~~

``tx_client.tuser.trigger`` (``elt_trigger_t``) is read on the SOF beat, the
same beat that gives the frame ID. The order engine copies it from the
sideband of any port's RX stream, because every port's local time is held to
the PHC.

===========  ========  =======================================================
Field        Width     Meaning
===========  ========  =======================================================
``valid``    1         the frame has a trigger and gives a sample
``locked``   1         ``stamp.locked`` of the trigger frame
``epoch``    4         ``stamp.epoch`` of the trigger frame
``sec``      2         bits 1:0 of ``stamp.sec``
``ns``       30        ``stamp.ns``
``subns``    4         ``stamp.subns``
===========  ========  =======================================================

A SOF gives a sample when it is stamped (``PORT_CTRL.enable`` is 1) and
``trigger.valid`` is 1, whether it goes to the log or to the completion FIFO.
The other beats' ``tuser`` is ignored.

Latency
~~~~~~~

Let S be the SOF stamp of the order (the stamp its TX SOF event carries) and
T the trigger. The latency L is in units of 1/16 ns:

* s = (S.sec - T.sec) mod 4, from the two low bits of the seconds;
* D = 16 x (S.ns - T.ns) + (S.subns - T.subns), a signed difference;
* L = D when s is 0, L = D + 16 x 10^9 when s is 1, L is positive and too
  large (see below) when s is 2, and L is negative when s is 3.

A negative L means a trigger later than its SOF. A positive L is clamped to
2^28 - 1 (16,777,215.9375 ns, about 16.8 ms), and a clamped sample always goes
to the overflow bin. Because of the two seconds bits, a trigger taken 0 to 2 s
before its SOF is measured correctly, and one older than 3 s wraps and can read
as a short or negative latency.

A sample is binned only when it has none of the four causes below. Otherwise
it is counted under the first cause in this order, and only there:

=====  ==================  ==================================================
Order  Cause               Applies when
=====  ==================  ==================================================
1      epoch mismatch      ``trigger.epoch`` differs from the SOF's epoch
2      port unlocked       the port was not locked at the SOF
3      trigger unlocked    ``trigger.locked`` is 0
4      trigger late        L is negative
=====  ==================  ==================================================

For example, a trigger with S.sec ending in binary 00 and T.sec ending in 11,
S.ns 120 and T.ns 999,999,900, gives s = 1 and D = 16 x (120 - 999,999,900),
so L = 16 x 220 = 3,520 (220 ns).

Bins and statistics
~~~~~~~~~~~~~~~~~~~

Each port has 64 bins, a base B (``HIST_BASE``, in 1/16 ns) and a bin width of
2^k sixteenths of a nanosecond (k is ``HIST_SHIFT``, 0 to 31). A binned sample
with latency L goes to bin:

* 63 (overflow) when L is 2^28 - 1 (clamped);
* 0 (underflow) when L < B;
* otherwise, with q = (L - B) >> k, bin q + 1 when q < 62 and bin 63 when
  q >= 62.

So bins 1 to 62 cover [B + (n - 1) x 2^k, B + n x 2^k) for bin n. With B = 0
and k = 4 (1 ns bins), a 220 ns latency (3,520) gives q = 220 and lands in
bin 63, and with B = 3,200 (200 ns) it gives q = 20 and bin 21.

Each port keeps these counters in each bank, every one cleared to 0 by a
clear:

=======  ==================  ================================================
Index    Name                Content
=======  ==================  ================================================
0..63    bin 0 to 63         samples in the bin, 32 bits, saturating
64       BINNED              samples binned (in any bin), 32 bits, saturating
65       MIN                 smallest L binned, 27:0, 0 while BINNED is 0
66       MAX                 largest L binned, 27:0, 0 while BINNED is 0
67       SUM_LO              sum of every L binned, bits 31:0
68       SUM_HI              sum of every L binned, bits 63:32
69       EPOCH_MISMATCH      samples not binned by cause 1, saturating
70       PORT_UNLOCKED       samples not binned by cause 2, saturating
71       TRIGGER_UNLOCKED    samples not binned by cause 3, saturating
72       TRIGGER_LATE        samples not binned by cause 4, saturating
73       LOST                samples lost at the crossing, saturating
=======  ==================  ================================================

The 64-bit sum saturates at 2^64 - 1. The counters saturate one by one, so
once BINNED has saturated (after 2^32 - 1 samples, about 115 s of one port at
line rate) the sum and the bins still move. Until then BINNED equals the sum
of the 64 bins, and the sum equals the sum of the samples binned.

Crossing
~~~~~~~~

Each port has a crossing of its own into the core, beside its event FIFOs,
which holds 4 entries. A sample is written at the second port clock edge
after its SOF edge. A sample that finds the crossing full is lost and counted in the port
domain. The count reaches the bank's LOST word as an entry of its own, written
in the first port cycle with room in the crossing and no sample to write, so
it lands in the bank that is active when that entry is taken. The port's
count of losses not yet sent saturates at 65,535. Losses happen only when the
core does not drain the crossing, since the unit takes one entry per core
cycle and four ports at line rate give one every 2.42 cycles.

The unit takes one entry per core cycle from the four crossings, in turn among
those that have one. While ``HIST_CTRL.enable`` is 0 every entry taken is
discarded, loss entries included. A sample reaches the stage where its bank
is chosen at most 40 ns after its SOF edge.

Banks
~~~~~

Bank 0 and bank 1 each hold every port's bins and counters. One bank is
active (``HIST_STATUS.ACTIVE``) and takes the samples. The other is frozen and
is read by the host through ``HIST_ADDR`` and ``HIST_DATA``. A driver works
like this:

#. After reset, wait for ``HIST_STATUS.INIT`` to clear, set ``HIST_BASE``,
   ``HIST_SHIFT`` and then ``HIST_CTRL.enable``.
#. At the end of an interval write ``HIST_CMD.SWAP``. The bank that was active
   is now frozen and holds the interval.
#. Write ``HIST_ADDR`` with the frozen bank and port 0, index 0, and read
   ``HIST_DATA`` 296 times. Each read returns one word and moves the address
   on, through indices 0 to 73 of port 0, then of ports 1, 2 and 3.
#. Write ``HIST_CMD.CLEAR`` and wait for ``HIST_STATUS.CLEAR_DONE`` (or
   ``READY``) before the next swap.

``HIST_CMD`` acts in the setup phase of its write, so the next transfer
already sees its outcome. A swap is taken only while the frozen bank is
clean, that is, a clear of it has finished since it was last active, and no
clear is running. Then ``ACTIVE`` toggles, ``READY`` clears and
``SWAP_DONE`` is set. Otherwise the swap is refused: ``SWAP_REFUSED`` is set
and nothing else changes. The swap falls between two samples. A sample whose
bank was chosen before the swap's setup edge is counted in the old bank, and
every later one in the new bank, so each sample lands in exactly one bank. A
sample whose SOF was more than 40 ns before that edge is therefore in the old
bank, and one whose SOF came after it in the new bank.

A clear zeroes the frozen bank in the background, from the setup edge of its
write. It writes one of its 128 rows in every core cycle in which no entry is
written into the active bank, and ends one cycle after the last row. So it
takes 129 core cycles while no entries arrive, and one cycle more for each
entry binned or counted meanwhile. While it runs, ``CLEARING`` is set, reads
of that bank return 0 and a swap is refused. At the end ``CLEARING`` falls,
``READY`` rises and ``CLEAR_DONE`` is set. A clear
written while one is running is ignored. A write with both ``SWAP`` and
``CLEAR`` set starts the clear and then refuses the swap.

A ``HIST_DATA`` read returns the addressed word of the frozen bank in the
same transfer (no wait states) and adds one to the address in its setup
phase. From index 73, or any index above it, the address moves to index 0
of the next port, and from port 3 to port 0, in the same bank. Indices 74 to
127 read 0. A read that addresses the active bank, or a bank being cleared, returns 0 and still
moves the address on, because the active bank's read port belongs to the
samples. Reading a bank only after a swap and before the clear of it gives a
consistent set: every word is fixed, and the SUM words need no shadow.

Resets
~~~~~~

The core reset clears the crossings, the losses not yet sent, the settings and
the status, and it stops the forming of samples in every port as it stops
events. The banks are register files with no reset, so after the core reset
the unit clears both banks, one row of each per core cycle, and ends 129 core
cycles after the reset, before it bins anything. Meanwhile ``INIT`` and
``CLEARING`` are set, reads return 0, a swap is refused, and every entry taken while ``HIST_CTRL.enable``
is 1 is counted in ``HIST_STATUS.INIT_DROPPED`` (one per sample, the count of
a loss entry), which saturates at 255. In practice it stays 0, because the
core reset also clears ``PORT_CTRL.enable`` and ``HIST_CTRL.enable``. Then
bank 0 is active and bank 1 frozen and clean (``READY``).

A port reset does not touch the crossing or the banks. A sample whose SOF was
accepted before ``port_rst_n[p]`` fell is still formed and written, like the
SOF event, and entries already in the crossing are binned. The loss count not
yet sent is kept. A sample that is in the unit's pipeline when the core reset
falls is lost with the banks.

Histogram registers
~~~~~~~~~~~~~~~~~~~

The registers sit at 0x600 to 0x63C in the extended build and are unmapped
(``pslverr``) in other builds. Addresses of the window not listed are
unmapped as well.

======  ================  ======  ==========  ====  ==========================================
Addr    Name              Access  Reset       Vol   Fields
======  ================  ======  ==========  ====  ==========================================
0x600   HIST_CTRL         RW      0           no    0 enable
0x604   HIST_CMD          W1S     0           no    0 SWAP, 1 CLEAR. Acts in the setup phase.
0x608   HIST_STATUS       mixed   0xA00       yes   0 SWAP_REFUSED, 1 SWAP_DONE, 2 CLEAR_DONE
                                                    (W1C); 8 ACTIVE, 9 CLEARING, 10 READY,
                                                    11 INIT, 23:16 INIT_DROPPED (RO)
0x60C   HIST_INT_EN       RW      0           no    one enable per W1C bit, 2:0
0x610   HIST_ADDR         RW      0           yes   6:0 index, 8:7 port, 12 bank
0x614   HIST_DATA         RC      0           yes   the addressed word. The read advances
                                                    HIST_ADDR.
0x620   HIST_BASE0        RW      0           no    27:0 base of port 0, 1/16 ns
0x624   HIST_SHIFT0       RW      0           no    4:0 bin width exponent k of port 0
0x628   HIST_BASE1        RW      0           no    as HIST_BASE0, port 1
0x62C   HIST_SHIFT1       RW      0           no    as HIST_SHIFT0, port 1
0x630   HIST_BASE2        RW      0           no    port 2
0x634   HIST_SHIFT2       RW      0           no    port 2
0x638   HIST_BASE3        RW      0           no    port 3
0x63C   HIST_SHIFT3       RW      0           no    port 3
======  ================  ======  ==========  ====  ==========================================

``HIST_STATUS`` reads 0xA00 from reset until the reset clear ends 129 core
cycles later, and 0x400 then. A new base or shift applies to samples binned
from the next core cycle, so a driver changes them while the unit is disabled,
or just before a swap, and discards that interval. ``irq`` also rises for the
bits of (``HIST_STATUS`` AND ``HIST_INT_EN``), from a register, one cycle
after the bits change, and as in ``STATUS`` a W1C write that meets a
hardware set leaves the bit set. ``BUILD`` bit 11 is 1 in the extended build.

Histogram requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

+------------------------------------------------+----------------------------------------------+
| Case                                           | Outcome                                      |
+================================================+==============================================+
| swap while samples of the old bank are in the  | they are counted in the old bank, and a      |
| update pipeline                                | HIST_DATA read in the next transfer sees     |
|                                                | them                                         |
+------------------------------------------------+----------------------------------------------+
| swap while a clear (host or reset) runs, or    | refused, SWAP_REFUSED, nothing else changes  |
| before the frozen bank has been cleared        |                                              |
+------------------------------------------------+----------------------------------------------+
| HIST_DATA read of a bank being cleared         | 0, and the address moves on                  |
+------------------------------------------------+----------------------------------------------+
| HIST_DATA read of the active bank              | 0, and the address moves on                  |
+------------------------------------------------+----------------------------------------------+
| clear while a clear runs                       | ignored                                      |
+------------------------------------------------+----------------------------------------------+
| SWAP and CLEAR in one write                    | the clear starts, the swap is refused        |
+------------------------------------------------+----------------------------------------------+
| samples from four ports in the same cycle      | all binned, one per core cycle, none lost    |
+------------------------------------------------+----------------------------------------------+
| samples to the same row in consecutive cycles  | each adds to the row as updated by the one   |
|                                                | before                                       |
+------------------------------------------------+----------------------------------------------+
| core reset in mid-update                       | both banks cleared, samples meanwhile        |
|                                                | counted in INIT_DROPPED                      |
+------------------------------------------------+----------------------------------------------+
| port reset in mid-update                       | nothing in the crossing is lost, and the     |
|                                                | sample of a SOF before the reset is formed   |
+------------------------------------------------+----------------------------------------------+
| HIST_STATUS W1C write and a hardware set of    | the bit stays set                            |
| the same bit                                   |                                              |
+------------------------------------------------+----------------------------------------------+

APB register map
----------------

The slave has no wait states (``pready`` is high in every access phase outside
reset). Every unmapped or misaligned address returns ``pslverr`` with read
data 0 and changes no state. Writes to read-only registers are ignored
without an error. ``pstrb`` selects the bytes written, and a command register
acts on the merged value. ``pprot`` is ignored. Read data is selected, and
the side effects of a read (the TIME_NS shadow latch, and the arming and pop
of a completion read) take place, in the setup phase of the transfer. A field given without a bit
range uses all 32 bits, and bits outside a field read 0 and are not stored.
The registers of a unit that a build leaves out stay mapped, read 0 and
ignore writes.

Access policies: RW read and write, RO read only, W1C write one to clear, W1S
write one to start (reads 0), RC read with a side effect, SH read from a
shadow. Volatile registers change without an APB write.

Global
~~~~~~

======  ===============  ======  ==========  ====  ==========================================
Addr    Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x000   ID               RO      0x454C5401  no    block identifier
0x004   BUILD            RO      build       no    3:0 ports, 8 servo, 9 one-step, 10 RX,
                                                   11 histograms
0x010   STATUS           W1C     0           yes   see below
0x014   INT_EN           RW      0           no    one enable per STATUS bit, 12:0
======  ===============  ======  ==========  ====  ==========================================

``BUILD`` reads 0x704 in the default build, 0x004 in the minimal build and
0xF04 in the extended build.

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
7    PORT_TIMEOUT       a port's clock-alive detector timed it out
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
0x044   TIME_SEC_LO      SH      none        yes   seconds 31:0 from the shadow
0x048   TIME_SEC_HI      SH      none        yes   15:0 seconds 47:32, 19:16 epoch
0x04C   TIME_FRAC        SH      none        yes   fraction from the shadow
0x050   SET_NS           RW      0           no    29:0 ns of a time write, saturated at
                                                   999,999,999
0x054   SET_SEC_LO       RW      0           no    seconds 31:0 of a time write
0x058   SET_SEC_HI       RW      0           no    15:0 seconds 47:32. The write requests the
                                                   time write.
0x060   STEP_NS          RW      0           no    29:0 ns of a step, saturated at 999,999,999
0x064   STEP_SEC_LO      RW      0           no    seconds 31:0 of a step
0x068   STEP_SEC_HI      RW      0           no    15:0 seconds 47:32 (signed). The write
                                                   requests the step.
0x070   ADDEND_FRAC      RW      0xC71C71C7  no    addend base fraction, held until
                                                   ADDEND_INT is written. Reads return
                                                   the value written.
0x074   ADDEND_INT       RW      0x2         no    7:0 addend base integer ns. The write
                                                   applies the base with ADDEND_FRAC,
                                                   saturated to 0x02_C71A9FBF ..
                                                   0x02_C71E43CF (nominal +/-10 ppm).
                                                   Reads return the integer of the base
                                                   in force.
0x078   FREQ_ADJ         RW      0           no    signed 2^-16 ppm, written values
                                                   saturate at +/-0x3840000 (900 ppm).
                                                   The write applies it.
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
TIME_SEC_LO, TIME_SEC_HI or TIME_FRAC does not reload the shadow. The shadow
has no reset value, and these three registers are undefined until the first
TIME_NS read. Writing
ADDEND_INT also makes the PHC recompute the effective addend.

After a core reset the rate unit computes the effective addend once, so
``PHC_STATUS`` bit 6 reads 1 in a read whose setup phase ends at one of the
first 81 rising edges of ``clk`` at which ``rst_n`` is high, and 0 from the
82nd edge on unless it has been given more work by then (a ``FREQ_ADJ``,
``ADDEND_INT`` or ``SLEW_OFFSET`` write, or a servo update).

Ports
~~~~~

Port p has its block at 0x100 + 0x40 x p.

======  ===============  ======  ==========  ====  ==========================================
Offset  Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x00    PORT_CTRL        RW      0           no    0 enable (stamping and log)
0x04    EGRESS_LAT       RW      0           no    14:0 egress latency, 2^-8 ns
0x08    INGRESS_LAT      RW      0           no    14:0 ingress latency, 2^-8 ns (RX builds)
0x0C    PORT_STATUS      RO      0           yes   0 acquired, 1 locked, 2 clock-alive timeout,
                                                   3 included, 4 TX stream included,
                                                   5 RX stream included
0x10    PORT_PHASE_ERR   RO      0           yes   signed filtered error, 2^-16 ns
0x14    TS_STATUS        mixed   0           yes   4:0 fill level (RO), 8 overflow (W1C)
0x18    TS_FRAME_ID      RC      0           yes   frame ID of the oldest capture, or 0
                                                   when empty. The read arms the
                                                   completion read.
0x1C    TS_NS            RO      0           yes   29:0 ns of the armed capture
0x20    TS_SEC_LO        RO      0           yes   seconds 31:0 of the armed capture
0x24    TS_SEC_HI        RC      0           yes   15:0 seconds 47:32, 19:16 epoch,
                                                   23:20 sub-ns, 31 valid, of the armed
                                                   capture. The read pops it.
======  ===============  ======  ==========  ====  ==========================================

EGRESS_LAT and INGRESS_LAT can be written only while PORT_CTRL.enable is 0.
A write to either while the port is enabled is ignored, because a change under
traffic would let a stream go backwards.

Port settings
^^^^^^^^^^^^^

A PORT_CTRL write takes effect in the core clock at the rising edge that ends
its access phase. The merger registers the port's enable once, so it treats
the port's streams by the new value from the next core cycle. The port's own
logic (TX and RX stamping, the one-step engine) takes the settings (enable,
EGRESS_LAT and INGRESS_LAT together) through a handshake register into
``port_clk[p]``. The register block starts a load in the cycle after the
write's access phase, and at most one load every 8 core cycles per port, so
a setting written within 8 cycles of the port's previous load starts up to 7
cycles later and carries the newest values. The port takes the settings at
the third or fourth rising edge of ``port_clk[p]`` after the core edge that
starts the load, and a SOF accepted in a port cycle that begins at or after
that edge is stamped under them.

================================  ==============================================
Effect of a PORT_CTRL write       Latency after the edge ending the access phase
================================  ==============================================
merger's port enable              1 core cycle
load leaves the register block    1 core cycle, up to 8 with a load in the
                                  8 cycles before
port logic takes the setting      the load plus 3 to 4 ``port_clk[p]`` cycles,
                                  at most 8 core and 4 port cycles (32.5 ns)
================================  ==============================================

These bounds hold while the port's clock runs. The handshake returns its
acknowledge within 4 port and 3 core cycles (about 19 ns), inside the load
spacing, so a load never waits for the one before it. A port in reset takes
its settings as usual and uses them once its reset has ended.

While the port's clock is stopped, the first load waits in the handshake
register and later writes wait behind it. Once the clock runs, the port takes
the waiting loads in turn, but it keeps the enable it had when its clock
stopped until the newest settings are in force, at most 10 port and 8 core
cycles (48 ns) after its first clock edge. It never stamps or ignores an
event under an enable that was overwritten while its clock was stopped, so
every event it takes after the restart is logged or counted. For example, a
driver that clears and sets ``PORT_CTRL.enable`` while the clock is stopped
leaves the port enabled throughout. The latencies of an older load can be in
force for a few cycles, while the port is still excluded after the stop.

Because the merger sees a disable up to 32.5 ns before the port does,
the port can still stamp events in that window, and the merger drains them
before the port's exclusion record (see Exclusion and inclusion).

Two-step completions
^^^^^^^^^^^^^^^^^^^^

The completion FIFO holds 4 captures. When it is full the newest capture is
dropped and TS_STATUS.overflow and STATUS.TS_OVERFLOW are set. The host reads
a capture as four words in order: TS_FRAME_ID, TS_NS, TS_SEC_LO and TS_SEC_HI.
The words are read from the FIFO's oldest entry in place, and an arming bit
keeps the four reads atomic:

- A TS_FRAME_ID read returns the oldest capture's frame ID (0 when the FIFO is
  empty) and arms the read of that port if its FIFO holds a capture.
- TS_NS, TS_SEC_LO and TS_SEC_HI return the oldest capture only while its
  port is armed, and read 0 otherwise.
- A TS_SEC_HI read of the armed port removes the capture and clears the
  arming. Read of a port that is not armed, it removes nothing.
- One read is armed at a time. A TS_FRAME_ID read of another port moves the
  arming there, or clears it when that port's FIFO is empty. The first port's
  remaining words then read 0, and its capture stays for its next read.

The valid bit (TS_SEC_HI bit 31) tells whether the four words returned a
capture. Frame ID 0 is a legal frame ID, so a driver should tell an empty
FIFO by the TS_STATUS fill level or by the valid bit. A driver that stops
reading when TS_FRAME_ID returns 0 leaves a capture with frame ID 0 at the
head, where it holds back the captures behind it. For example, a driver reads TS_FRAME_ID of an empty FIFO and gets 0,
and a capture arrives before it reads TS_SEC_HI. That read returns 0 with valid
clear and leaves the capture in the FIFO, and the next four-word read returns
it whole. A driver that reads completions of several ports from more than one
thread must hold a lock across the four reads.

The FIFO keeps each capture with the low 10 bits of its seconds, as the ports
capture it, and the arming read rebuilds the rest the way the merger extends a
capture. TS_SEC_LO and TS_SEC_HI give the seconds nearest to the PHC seconds
of the capture's epoch that end in those 10 bits. For a capture of the
current epoch these are the PHC seconds at the arming read, and for one of
the previous epoch the last PHC seconds before the step that ended it. A
capture read less than 500 s after it was taken therefore reads its full
seconds, even across a step. For a capture that is two or more epochs old at
the arming read, the seconds above bit 9 are not defined.

Host read rate
^^^^^^^^^^^^^^

A port sending minimum-size frames (26.88 ns apart) that are all two-step
requests makes one capture every 9.68 core cycles. The FIFO does not drop
such captures while the host reads that port's completions back to back,
starting a four-word read every 8 core cycles (four transfers of two cycles
with no idle cycle between them). A host that reads more slowly than the port
makes captures loses the difference. At one read every 12 core cycles, for
example, 1 - 9.68 / 12 = 19% of the captures are dropped, and each drop sets
TS_STATUS.overflow.

The rate follows from how the merger hands captures on. It passes a port's
captures in time order, at most one record per core cycle, each once the
frontier of every port has passed it, and the release overhead of an event
lies between about 19 ns (a watermark written, crossed and taken through the
four read-side registers) and 85 ns (see Lossless envelope). Captures made
26.88 ns apart can therefore reach the FIFO up to S = 85 - 19 = 66 ns closer
together, and in any window of t at most 1 + (t + S) / 26.88 ns of them
arrive. A host reading back to back arms a read at most 8 core cycles after a
capture arrives and pops it 6 cycles later, so each capture leaves within 14
core cycles (38.9 ns). In that window at most 1 + (38.9 + 66) / 26.88 = 4.9,
so 4, captures arrive, which the FIFO holds, and since the host pops one
capture every 8 cycles against one made every 9.68 the backlog does not grow.
With a read every 9 cycles the window is 41.7 ns and the same sum reaches 5,
so the margin is gone.

Note that a frontier that stalls for longer than the envelope allows, such as
that of a port whose clock has stopped and that is not yet excluded, holds
every port's captures and can release more than 4 of one port back to back.
Captures are then dropped whatever the host's rate.

Merger
~~~~~~

======  ===============  ======  ==========  ====  ==========================================
Addr    Name             Access  Reset       Vol   Fields
======  ===============  ======  ==========  ====  ==========================================
0x200   TIMEOUT_BOUND    RW      24          no    clock-stop bound, core cycles (16 to 255)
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

Present when the build has the servo. Otherwise the block reads 0 and ignores
writes, and its addresses stay mapped.

======  =================  ======  =====  ====  ========================================
Addr    Name               Access  Reset  Vol   Fields
======  =================  ======  =====  ====  ========================================
0x400   SERVO_CTRL         RW      0      no    0 enable, 1 source (0 reference, 1 host)
0x404   SERVO_KP           RW      0      no    23:0 proportional gain
0x408   SERVO_KI           RW      0      no    23:0 integral gain
0x40C   SERVO_STEP_TH      RW      0      no    29:0 step threshold, ns
0x410   SERVO_CLAMP        RW      0      no    25:0 frequency clamp, 2^-16 ppm,
                                                written values saturate at
                                                0x3840000 (900 ppm)
0x414   SERVO_OFFSET       RW      0      no    host offset, signed 2^-8 ns
0x418   SERVO_STATE        RO      0      yes   1:0 free-run, acquire, locked, holdover
0x41C   SERVO_FREQ         RO      0      yes   frequency word in force
0x420   SERVO_LOCK_TH      RW      0      no    15:0 lock threshold, 2^-8 ns
0x424   SERVO_LOCK_COUNT   RW      0      no    7:0 samples under the threshold to lock
0x428   SERVO_LAST_OFFSET  RO      0      yes   last sample taken, signed 2^-8 ns
======  =================  ======  =====  ====  ========================================

With ``SERVO_CTRL.source`` 1, a write to SERVO_OFFSET feeds one sample, the
merged word, to the servo in the next cycle, whatever the strobes. Every
servo setting resets to 0, so software sets the gains, thresholds and clamp
before it enables the servo.

Reference I/O
~~~~~~~~~~~~~

======  =================  ======  =====  ====  ========================================
Addr    Name               Access  Reset  Vol   Fields
======  =================  ======  =====  ====  ========================================
0x500   REF_CTRL           RW      0      no    0 reference enable, 1 output enable
0x504   REF_PERIOD         RW      0      no    29:0 reference period, ns (10,000 to 10^9)
0x508   REF_WINDOW         RW      0      no    23:0 edge window, ns
0x50C   REF_MIN_WIDTH      RW      0      no    23:0 minimum pulse width, ns
0x510   REF_OFFSET         RO      0      yes   last reference offset, signed ns
0x514   REF_DISCARD_LIMIT  RW      0      no    3:0 discarded samples before holdover
0x520   OUT_START_NS       RW      0      no    29:0 first output edge, ns within the second
0x524   OUT_PERIOD         RW      0      no    29:0 output period, ns
0x528   OUT_WIDTH          RW      0      no    29:0 output high time, ns
======  =================  ======  =====  ====  ========================================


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
| TS_SEC_HI read that pops a capture, in the     | the capture is queued behind the pop, and    |
| cycle a capture arrives                        | is kept even if the FIFO was full before     |
+------------------------------------------------+----------------------------------------------+
| a capture arriving between the TS_FRAME_ID     | the read is not armed, its later words read  |
| read of an empty FIFO and its TS_SEC_HI read   | 0 and the capture stays for the next read    |
+------------------------------------------------+----------------------------------------------+
| a capture pushed into an empty FIFO in the     | the frame ID, the arming and the seconds     |
| setup cycle of a TS_FRAME_ID read              | rebuild all take the FIFO before the push:   |
|                                                | the read returns 0, is not armed, and the    |
|                                                | capture stays for the next read              |
+------------------------------------------------+----------------------------------------------+
| FREQ_ADJ write while the rate unit is busy     | the ramp turns towards the newest word from  |
|                                                | the word in force                            |
+------------------------------------------------+----------------------------------------------+
| SLEW_OFFSET write while a frequency job runs   | the frequency job ends first, then the slew  |
|                                                | extra is computed                            |
+------------------------------------------------+----------------------------------------------+
| FREQ_ADJ or base write while a slew extra is   | the slew's computation is restarted after    |
| computed, which is less than 80 cycles after a | the frequency job                            |
| SLEW_OFFSET write that found the rate unit     |                                              |
| idle                                           |                                              |
+------------------------------------------------+----------------------------------------------+
| FREQ_ADJ or base write 80 or more cycles after | the extra stays as computed, because its     |
| such a SLEW_OFFSET write                       | computation ends there, five cycles before   |
|                                                | the ports get it                             |
+------------------------------------------------+----------------------------------------------+
| SLEW_OFFSET writes that keep restarting a      | the slew goes first, so the ramp's next step |
| slew's computation during a ramp               | waits until a slew's computation ends        |
+------------------------------------------------+----------------------------------------------+
| TS_FRAME_ID read in the cycle a step is        | the seconds are rebuilt against the          |
| applied                                        | capture's own epoch, so they are exact       |
|                                                | either way                                   |
+------------------------------------------------+----------------------------------------------+
| SERVO_OFFSET write in a build without the      | ignored, no sample is fed                    |
| servo                                          |                                              |
+------------------------------------------------+----------------------------------------------+
