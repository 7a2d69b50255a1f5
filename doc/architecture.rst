Eltanin-TSU architecture
========================

We keep one PTP hardware clock (PHC) in the core clock and a small time
counter beside each MAC, in that MAC's own clock. A phase loop holds each port
counter to the PHC, so a frame is stamped in the cycle it meets the MAC and no
time value ever crosses a clock boundary. Stamps and order-engine decisions
become events. They cross into the core clock through asynchronous FIFOs, and
the audit merger puts them in (epoch, time) order, compacts them and writes
them into a 16 KB log buffer. A DMA engine copies the log into a ring in host
memory.

.. code-block:: text

              APB                                              AXI4 write
               |                                                   ^
          +---------+    +-------+    +--------------------+   +---------+
          |  regs   |--->|  PHC  |--->| port time (core)   |   | log buf |
          +---------+    +-------+    +--------------------+   |  + DMA  |
               ^             |          |  markers ^ trim      +---------+
               |             v          v          |                ^
               |        +--------------------------------+          |
               |        | elt_port x4 (port clock)        |          |
      TX client ------->| port time, TX stamp, one-step   |-----> TX MAC
      decisions ------->|                                 |
      RX MAC   -------->| RX stamp                        |-----> RX client
               |        +--------------------------------+          |
               |                     | events                        |
               |                     v                               |
               |        +--------------------------------+          |
               +--------| merger: FIFOs, release, gaps   |----------+
                        +--------------------------------+

Clocks and resets
-----------------

The core runs at 360 MHz and carries the registers, the PHC, the core half of
every port time unit, the read side of the merger, the log buffer and the DMA.
Each port runs at 390.625 MHz, the 64-bit 25GBASE-R MAC-client clock, and
carries the port half of its time unit, TX stamping and the write side of its
event FIFOs. All five clocks are asynchronous.

Every reset is active low, asserted asynchronously and released through a
synchronizer in its own domain. The core reset also reaches each port through
a synchronizer, so port logic is reset by either. The event FIFO pointers are
the exception. Both pointers are reset by the core reset only, so a port reset
can never make the two sides disagree. The logic that writes a port's FIFO
takes the port reset with its assertion synchronized to the port clock as
well, because an asynchronous assertion inside the setup window of the write
pointer (which that reset does not clear) could leave the pointer half
updated.

Only four primitives cross clocks, each behind a wrapper: a bit synchronizer,
a toggle synchronizer for pulses, a handshake register for quasi-static
bundles and the asynchronous FIFO with Gray pointers.

PHC and steps
-------------

The PHC adds a 40-bit addend (8.32 ns) to {nanoseconds, fraction} every core
cycle and wraps at 10^9 ns. The 62-bit accumulate with a rollover compare
does not fit in 2.78 ns, so the rollover decision for the next cycle is made
one cycle ahead from registered values and the fraction and nanosecond adds
are split.

The rate unit turns the frequency word (signed, 2^-16 ppm) into
``addend = base + round(base x adj x 2^-16 x 10^-6)`` with a serial shift-add
multiplier, in under 100 cycles, and swaps the new addend in at once. A slew
adds a bounded extra amount each cycle until its offset is used up, at most
500 ppm, so time stays monotonic. Every rate change is announced to the port
time units, which feed it forward.

Steps are scheduled rather than applied at once. A step, a time write (turned
into the equivalent step at the instant of the write) or a servo step picks
T = now + 2 us and sends the step, T, the new epoch and the new high seconds
to every included port. The PHC applies the step when its time reaches T, and
each port applies it when its own time reaches T, so every time base changes
epoch within the lock error of the others and a step costs no records. Only
one step is pending at a time. A step completes when T has passed and every
included port has echoed it. Excluded ports are not waited for, because their
reacquisition always starts from the current PHC. At most two epochs are in
flight, and the merger keeps the seconds difference of the last step to
extend captures of the previous epoch.

Port time transfer
------------------

The port half counts local time with 10-bit seconds, 30-bit nanoseconds and a
24-bit fraction, advanced by 2.56 ns plus a signed trim every MAC cycle. Its
high seconds come with each step and increment whenever the 10-bit seconds
wrap. Every 256 MAC cycles it toggles a marker, which crosses to the core
through the toggle synchronizer, together with an echo of the trim it has
applied.

The core half keeps a mirror of each port's time at each marker. The port
changes its trim only at a marker and applies steps only at times the core
chose, so the mirror advances by 256 times the addend in force plus any step
whose T fell in the interval. When a marker arrives, the core half captures
the PHC, removes the mean synchronizer delay and takes the difference in the
marker's own epoch. The marker period is 235.9 core cycles, so the detection
phase sweeps the core cycle and an average over at least 21 markers removes
the quantization.

The trim is a feed-forward of the PHC rate offset scaled by 2.56 / 2.7778
(0.9216, a shift-add) plus the output of a PI loop with power-of-two gains.
A servo update or a slew edge then leaves the loop alone, and the loop only
tracks the port oscillator. The trim crosses as one narrow word through the
handshake register. The four core halves share one arithmetic datapath,
which serves a marker in a few cycles.

A large error, after reset or a clock stop, is removed by a port-only step.
A port is acquired below 100 ns and locked once the filtered error has stayed
under 0.75 ns for 32 markers. It loses lock above 1.25 ns or on a marker
timeout. No port is made acquired while a step is pending, and an acquisition
that a step interrupts starts again from the new PHC time and epoch.

Port data path
--------------

Everything on the port side is built around one idea: a stamp is formed once
per frame, from local time in the cycle the frame meets the MAC, and every
later use reads that copy. The TX and RX streams pass the port with no stall.
TX has no register stage at all, and RX has one, because its sideband has to
wait for the stamp.

The TX stamp unit watches the handshake at ``tx_mac``. The first beat the MAC
accepts is the SOF, and its stamp is local time plus the egress latency, which
is also the predicted egress time for the one-step engine. The frame ID,
speculative flag and two-step request travel in ``tuser`` on that beat.
Decisions come on their own interface with no ready and are stamped the same
way. A decision can arrive in the SOF cycle of the next frame, so the unit
produces up to two events in a cycle, decision first, sharing one stamp.

We form the stamp in a single cycle. The latency is below 128 ns, so it is
added to the low 7 bits of nanoseconds and the 8 fraction bits we keep (a
15-bit add), while the upper 23 bits of nanoseconds, the 10-bit seconds and
the high seconds only take a carry. Their increments are computed from local
time in parallel with the add, and the carry picks them. The second rolls
over exactly when the carry meets the top value of the upper nanoseconds
(1e9 / 128 - 1), so no 30-bit compare is needed. The RX side does the same
with a borrow. The result is registered once as the stamp of both event
slots. Unregistered, it is also the TX frontier, because a frame starting in
that cycle would get exactly that stamp.

The one-step engine sits on the wires from ``tx_client`` to ``tx_mac``. It
counts beats, keeps two flags (the frame still matches, and which
encapsulation) and takes a copy of the SOF stamp in the cycle the TX stamp
unit reports it. That is one cycle after the SOF, and the earliest beat that
needs the copy (beat 2 of an Ethernet II Sync) cannot reach the MAC before the
cycle after that. The 38 high bits of the seconds are only needed here, so
the TX stamp unit does not register them. The engine copies them straight
from the carry logic in the SOF cycle itself. Every patched byte is then a
function of the beat count, the two flags, the stamp copy and at most one bit
or nibble of the same beat:

===============  ===========  ==============================================
Encapsulation    Beat         Bytes written
===============  ===========  ==============================================
Ethernet II      2            6 to 7, correctionField high bytes, zero
Ethernet II      3            0 to 5, correctionField, sub-ns in byte 4
Ethernet II      6, 7         originTimestamp
UDP              5            0 to 1, checksum, zero
UDP              6            2 to 7, correctionField high bytes, zero
UDP              7            0 to 1, correctionField, sub-ns in byte 0
UDP              9, 10        originTimestamp
===============  ===========  ==============================================

Because nothing is registered on the data path, backpressure cannot split a
field. A held beat is patched the same way in every cycle it waits.

The RX stamp unit registers ``rx_mac`` once into ``rx_client``. At the SOF it
loads one copy of local time minus the ingress latency (epoch, 48-bit seconds,
nanoseconds, sub-ns and lock), through a clock gate, and the sideband of the
last beat reads that copy. The parser runs on ``rx_mac`` beside it with the
same beat count and match flags as the one-step engine, and raises the event
one cycle after the beat that holds sequenceId. The sequenceId itself is read
from the ``rx_client`` register, which holds that beat in that cycle, so
nothing else is stored for it. The RX frontier is local time minus the
ingress latency, taken straight from the subtractor, except while a frame
that can still give an event is in flight, when it is the copy.

Frame tracking in all three units is reset by the port reset alone, because
the streams keep flowing through a core reset. Stamps and events need
``PORT_CTRL.enable``, which the core reset clears, so nothing is stamped
until the host turns the port back on. Without the one-step engine the TX
wires carry the stream unchanged, and without RX stamping ``rx_client`` is
``rx_mac`` in the same cycle with a zero sideband and no RX logic at all.

Event streams and the merger
----------------------------

Each port has a TX stream and, with RX stamping, an RX stream, each with its
own asynchronous FIFO (16 and 4 entries). One latency is added to every event
of a stream, so a stream is in time order, but TX and RX of one port are not
in order with each other, so the merger merges up to eight streams.

FIFO entries carry their time as a delta from the stream's previous entry,
with a full base entry after reset, on an epoch change or when the delta does
not fit. When a stream has been idle for 4 MAC cycles and its writer sees the
FIFO empty, the writer adds a watermark with the stream's frontier, the
lowest time it can still produce. Watermarks are only written into an empty
FIFO because a watermark queued behind waiting events cannot be used early,
and at full load it would only take space from events. An event that finds
the FIFO full is dropped and counted, and the count follows as a loss entry.

The read side rebuilds each head, extends it against the PHC seconds of its
epoch and keeps each stream's frontier. The smallest head is released when it
is not above the frontier of any included stream. One record per core cycle
is needed at full load, and a tournament cannot close that loop at 360 MHz,
so we keep a registered precedence matrix over the heads and, when a stream
pops, compare only its successor (read a cycle ahead) with the other heads.

A port whose marker stops for the programmed bound, or that is in reset, is
excluded: its FIFOs are drained first, then an exclusion record is written at
its last frontier. Once the port is acquired again and no step is pending,
its frontier holds back release at once, and the inclusion record is written
when that frontier passes the last released record. Losses of every kind are
reported by one gap record, which carries the time of the last released
record so that it never moves log time.

Records are compacted to 8 bytes when the epoch is unchanged and the delta
from the previous record fits in 24 bits of 1/16 ns. Two-step captures leave
the TX stream at the read side and go to the port's completion FIFO in the
register block.

Log buffer and DMA
------------------

The log buffer is one single-port RAM of 512 words of 256 bits behind the RAM
wrapper. On ASAP7 the wrapper builds it from two fakeram7_256x256 macros,
because the platform has no 16 KB macro and its macros have no write mask. A
packer collects records into the current word and writes whole words. It keeps
the image of that word, so a partly filled word that was flushed is written
again, whole, when more records arrive. The packer has priority over the DMA
at the RAM port.

The DMA engine writes INCR bursts of up to 64 beats of 128 bits, never across
a 4 KB boundary or the ring end, with up to 16 bursts outstanding. At the
target the log carries about 2.7 GB/s, so with 2 us of write latency about
5.5 KB is in flight, which short bursts could not cover. Buffer space is freed
only by an OKAY response, so an SLVERR or DECERR halts the channel with
nothing lost. The producer pointer is written back only after every burst
below it has been answered.

Area and timing
---------------

The area budget is 35,000 standard cells for the default build, excluding
the SRAM macro, and 1,800 flip-flops per port. Wide storage with a write
enable is clock-gated through the wrapper. The long paths that are pipelined
from the start are the PHC and port accumulators, the merger release loop,
the extension and delta computation, the DMA's 4 KB and ring-end split and the
register read multiplexer.
