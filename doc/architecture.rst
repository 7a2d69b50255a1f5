Eltanin-TSU architecture
========================

We keep one PTP hardware clock (PHC) in the core clock and a small time
counter beside each MAC, in that MAC's own clock. A phase loop holds each port
counter to the PHC, so a frame is stamped in the cycle it meets the MAC and no
time value ever crosses a clock boundary. Stamps and order-engine decisions
become events. They cross into the core clock through register-file FIFOs, and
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
a synchronizer, so the port's time and stamping logic is reset by either,
though the streams are not. The event FIFO pointers are the exception. Both
pointers are reset by the core reset only, so a port reset can never make the
two sides disagree. The logic that writes a port's FIFO takes the port reset
with its assertion synchronized to the port clock as well, because an
asynchronous assertion inside the setup window of the write pointer (which
that reset does not clear) could leave the pointer half updated. The event
flags of the TX and RX stamp units take the same port and core resets as the
writer, and a restart of the port's time logic stops the writer and the
counter alone (see Port time transfer). The streams close at once, but a SOF,
decision or RX event taken in the last cycle before a port reset is still
offered to the writer in the next cycle, while the writer still runs, and is
logged or counted as lost. Resets that come from the same source share their
synchronizer, except the writer's, which also takes the restart. The port's
alive bit runs on the stamp units' reset, its time counter on the writer's,
and the TX stream gate is the RX gate delayed by one flip-flop, which gives
the three-cycle release it had with a synchronizer of its own.

Only three primitives cross clocks, each behind a wrapper: a bit
synchronizer, a handshake register for quasi-static bundles and markers, and
the asynchronous FIFO with Gray pointers. Resets enter each domain through a
reset synchronizer.

The library's flip-flops have only an inverted output, so the stages of the
bit and reset synchronizers alternate in polarity. The first stage of a bit
synchronizer holds the complement of its input and takes a source register's
inverted output directly, and no gate sits between two stages. The
handshake register's destination copy holds the complement of the source
register for the same reason.

The handshake register keeps its bundle in a source register and, by
default, a copy on the destination side that changes only with an update.
The copy can be left out where the destination takes each bundle into
registers of its own anyway, as the port half of the time unit does with
trim and step words. The update then rises in the cycle the request is taken
and the bundle is read from the source register in that cycle. The source
cannot load again until the acknowledge has crossed back, which is at least
two source cycles after that edge, so the read is safe for any ratio of the
two clocks. The bundle registers can also be written through clock gates
instead of enable multiplexers. The settings crossing and the downward time
link use the gates, which saves about 100 cells a port.

PHC and steps
-------------

The PHC adds a 40-bit addend (8.32 ns) to {nanoseconds, fraction} every core
cycle and wraps at 10^9 ns. The 62-bit accumulate with a rollover compare
does not fit in 2.78 ns, so the rollover decision for the next cycle is made
one cycle ahead from registered values and the fraction and nanosecond adds
are split. The fraction carry is also known a cycle ahead: the carry of the
next cycle is floor(S / 2^32) less this cycle's carry, where S is the
fraction plus both addends' fractions. Every select on the carry then starts
at a register. The addend reaches the accumulator through two registers, the
next cycle's addend and the one in force, because the rollover lookahead
needs both. The first of them is where the frequency-adjusted addend and the
slew extra are added.

The rate unit turns the frequency word (signed, 2^-16 ppm) into
``addend = base + round(base x adj x 2^-16 x 10^-6)`` with a serial shift-add
multiplier, in 78 cycles. The multiplier has one 43-bit adder, which also
does the rounding and the final add to the base. Only the choice of the next
term and its low 15 bits are registered, and the adder is written as a carry
lookahead over bytes, because a 43-bit ripple with the term logic in front of
it does not close. A slew adds a bounded extra amount each cycle until its
offset is used up, at most 500 ppm, so time stays monotonic. Every rate
change is announced to the port time units, which feed it forward.

A new word is not applied in one step. A port adopts a new trim at its next
marker, so it runs on the old rate for one to two marker periods after a
change, 1.5 on average. A 900 ppm step therefore left a port about 1.2 ns
behind. The port loop needs tens of microseconds to take that out, and it
can hardly act when the trim is near its limit, as it is with the word at one
bound and a slew on top. So the rate unit keeps the upper bits (26:21) of the
word in force in a 6-bit register and moves them by one towards those of the
written word with every job, one job every 79 cycles, taking the low 21 bits
from the written word. A step is then 32 ppm, and the first at most 64 ppm.
While steps remain, the rate sent to the ports is the adjustment plus or
minus 1,638,400 (4.3 steps at the nominal base, 0.94 us of ramp), so the
trims lead the PHC by about the time a port takes to adopt them. The lead is
added and taken off again by two extra passes through the multiplier's
adder. Words are bounded at 900 ppm, so the ramp needs only 27 bits of them,
and the rate unit asserts that the upper bits of its input are a sign
extension.

What the ramp leaves is small. With the lead a port lags only at the start of
a ramp, and overshoots by the same amount at its end, about s x L^2 / 2 with
s = 134 ppm/us (the ramp at the port) and L = 0.94 us, or 0.06 ns. The
adoption delay is 1.5 marker periods less the service delay, 0.90 to 0.97 us,
so the lead is off by at most 0.05 us, which costs 0.09 ns over the whole
1,800 ppm that the servo clamp allows. A model of the port loop (gains 1/16
and 1/256 per marker, every marker phase, service delays of 10 to 150 ns)
gives at most 0.23 ns for 1,800 ppm and 0.19 ns for 900 ppm, against 2.1 ns
and 1.04 ns for a step. The longest ramp, 12.5 us across the clamp range, ends
well inside the shortest servo period that the tests use (64 us), and it
delays the servo's correction by half its length.

A slew's start and end are 500 ppm steps of the same kind, and we treat them
with a delay rather than a ramp. The extra goes into the rate for the ports
four cycles after the rate unit has it, and into the addend 256 cycles
(0.71 us) later. Towards the end the rate drops it once floor(R / 256) is at
most the extra, R being the remainder, so the ports stop about 256 cycles
before the PHC does. A port then adopts the change between 0.5 marker periods
early and 0.5 late, which the loop model puts at 0.26 ns at most, against
0.59 ns before.

A slew that is replaced, reversed or stopped by a new write ends the same way,
while the new slew starts at once. The rate for the ports drops the old extra
at once and takes the new one once the rate unit has it, so the ports see a
sequence of segments, each a run of one extra, with gaps of at least one
computation between them. The PHC replays that sequence 256 cycles later. A
free-running 8-bit counter stamps the cycle in which the ports get a segment
and the write that ends it, and the PHC starts and stops the segment when the
counter comes round to those stamps. The new extra only overwrites the rate
unit's result after the write that ended the old segment, so the ports' open
segment needs no copy. A segment ended inside its lead goes into a small
queue with its extra, sign and both stamps, and a segment still open when its
lead ends is taken by the PHC against the remainder of the offset, which the
register still holds. Only that open segment can run to its natural end,
because 255 extras of at most 500 ppm of the base (below 2^24 in 2^-32 ns)
stay under the least offset of 1 ns.

Writes can come at any rate, so several segments can be ended within one lead.
The ports take a new extra at least 85 cycles after its write, so segments
start at least 85 cycles apart and no more than three ended ones wait for the
PHC. The queue holds three entries of 41 bits (24-bit extra, sign, two
stamps). The ports never lag or lead the PHC by more than the extras of the
current lead, and a port sees every change of its slew extra 256 cycles before
the PHC makes it.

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

The step scheduler has 2 us to get ready, so it works in small pieces. Over
five cycles after the request it forms T, the signed step (for a time write,
the written time minus now) and the stepped time at T, with one adder a stage
and every 48-bit seconds add done as two 24-bit halves. The step and T are
turned into their final values in the registers that first held the request
and the current time, so the scheduler keeps one copy of each. The command
goes to the port time core in the sixth cycle, with the step as a positive
add modulo 1,024 s, which is all a port needs, and it is read straight from
those registers. While the step waits, the scheduler tracks how far time_now
is from T in whole nanoseconds, and it keeps the landing nanoseconds (the
stepped time at T plus that distance) in the same way, so the crossing cycle
only compares the landing value with 10^9 and picks it.

Synthesis maps a plain adder as a ripple chain of about 55 ps a bit, so we
keep late signals away from the start of long chains. Where a fraction carry
decides whether the seconds go up by one (the second rollover, the stepped
seconds and the seconds offset of a step), the increment is written as a
prefix of ones from the early operand that the carry only masks at the last
gate. Written as a select between x and x + 1, synthesis folds the carry back
into the incrementer's carry-in. Even a prefix of ones is a 48-gate chain,
and synthesis moved the carry to its start, so the prefix is split into
bytes. Six registered flags say whether every byte below a given byte is all
ones, and only the chain inside one byte follows the carry. The flags of the
running seconds trail them by a cycle. That is safe because a rollover is
never followed by another in the next cycle, and after a step the flags are
taken from the stepped seconds, which the scheduler prepared long before.

Synthesis keeps 1,071 flip-flops in the PHC (``make synth``, commit
60e63ec), more than twice its budget of 400. The table gives what the
registers of the RTL hold. Time, the two addend registers and the slew
remainder are the clock itself. The step scheduler keeps the step, T and the
stepped seconds, because the ports need the step and T, the merger needs the
step's seconds and the crossing needs the stepped time.

====================================================  ==========
Storage                                               Flip-flops
====================================================  ==========
time (seconds, nanoseconds, fraction)                        110
addend, next and in force                                     80
slew remainder, extra, rate, stamps and state              139
slew queue (three segments, valid bits, pointers)           130
slew extra and sign in the addend pipeline                   32
rate offset for the ports and its change flag                 33
epoch, seconds offset of the last step                        52
carry, rollover and seconds byte flags                        15
rate unit multiplier (accumulator, multiplier)                84
rate unit results (addend, adjustment, slew extra)           109
rate unit control, ramp and low term bits                     44
step: request and stepped seconds                             48
step: step value (seconds and nanoseconds)                    78
step: T (nanoseconds, low seconds)                            40
step: distance from T and landing nanoseconds                 48
step: control, pending ports, byte flags                      30
====================================================  ==========

Port time transfer
------------------

The port half counts local time with 10-bit seconds, 30-bit nanoseconds and a
24-bit fraction, advanced by 2.56 ns plus a signed trim every MAC cycle. Its
high seconds come with each step and increment whenever the 10-bit seconds
wrap. Every 256 MAC cycles it sends a marker, which crosses to the core
through a handshake register, together with an echo of the trim it has
applied.

The trim is a signed 17-bit count of 2^-24 ns, so it is limited to about
0.0039 ns (1,526 ppm). That covers a port 100 ppm off with the PHC up to
1,426 ppm from nominal, which is the limit the specification states. The
register block bounds the frequency word, the slew and the addend base so
that the PHC stays within 1,410 ppm, and we chose that over an 18th bit in
every trim register. The whole part
of the addend is therefore always 2 ns and only the 24-bit fraction is a
real add. Each cycle the
nanoseconds go up by 2 or 3, depending on the fraction's carry, and they can
only pass a second from the last three values below it. The counter is
therefore an incrementer with a check of its low two bits, and the rollover
needs no lookahead.

A step reaches the port as five words with T, the stepped time at T (we call
it R) and the new epoch and high seconds. T is never more than a few
microseconds from the port's time when it arrives, so it carries only two
bits of seconds, and the port compares them modulo 4, taking a T one second
ahead as not yet reached and one or two behind as passed. Within the same
second we compare only the low 16 bits of T's nanoseconds, as a wrap-safe
difference, and the step banks keep no more of them (14 fewer flip-flops). A
step goes only to an acquired port, with T 2 us past the PHC or marker time,
and local time only moves forward, so an armed T stays within about 2.2 us
of local time, well inside the +/-32 us that 16 bits resolve. In simulation
the port half also keeps the full T and asserts that both comparisons agree.
The port keeps one counter. Its
compare of local time against T is registered, and in the cycle after it
fires the counter loads R plus the distance it has already run past T plus
this cycle's advance. That distance is under two addends, so three bits of
nanoseconds give it, and because 10^9 is a multiple of 8 this holds across a
second. Only an R in the last 16 ns of a second can wrap when the small
distance is added, and only then can the seconds or high seconds move. The
core half forms R, because one copy there serves four ports.

The core half keeps a mirror of each port's time at each marker. The port
changes its trim only at a marker and applies steps only at times the core
chose, so the mirror advances by 256 times the addend in force plus any step
whose T fell in the interval. When a marker arrives, the core half captures
the PHC, removes the mean synchronizer delay and takes the difference in the
marker's own epoch. The marker period is 235.9 core cycles, so the detection
phase sweeps the core cycle and an average over at least 21 markers removes
the quantization.

A PHC step has the same add for every port, and only one port-only step is
outstanding at a time, so the core half keeps one copy of each instead of one
per port. Port-only steps are planned in the step buffer itself. A port that
needs one while another port's step is outstanding waits for its next marker.
Step words go down from one index: every port that is sent the step takes the
current word before the next one is offered. After a core reset the four
ports therefore acquire one after another, about 3 us apart.

The trim is a feed-forward of the PHC rate offset scaled by 2.56 / 2.7778
(0.9216, a shift-add) plus the output of a PI loop with power-of-two gains.
A servo update or a slew edge then leaves the loop alone, and the loop only
tracks the port oscillator.

At the rate bounds the trim runs within about 16 ppm of its limit, and the
proportional term alone swings by about 130 ppm with the quantization of the
marker detection, so the trim is clamped at times. The integral is bounded so
that the feed-forward less the integral stays within the trim's range. It
therefore cannot wind up while the trim is clamped, and a later drop of the
rate finds it where the oscillator needs it. We bound the integral rather
than hold it while the trim is clamped, because the clamp follows the swing,
and a hold would take errors of one sign only and pull the port off by
several tenths of a nanosecond. The bounds come from the feed-forward
register, so the integrator's own path keeps one compare against each bound. The trim crosses as one narrow word through the
handshake register, which keeps no destination copy on this link. The port
half takes a trim into its pending register and a step slice into its bank
in the cycle the word's request is taken. The four core halves share one
arithmetic datapath, which serves a marker in a few cycles.

The state that a port needs only while its marker is served lives in a
register file (``u_state``, one fakeregfile 32x46 behind the register file
wrapper), and the shared datapath reads and writes it one row at a time. The
mirror must be exact to the trim's step of 2^-16 ns at every marker, or the
measured error would drift, so it is kept whole. Each port has three rows of
46 bits:

==========  ==================================================  ====
Row         Fields                                              Bits
==========  ==================================================  ====
mirror      nanoseconds and fraction (2^-16 ns)                 46
base        seconds, trim slot 0, trim slot 1                   44
loop        integrator                                          24
==========  ==================================================  ====

A trim that has been sent takes effect only at the port's next marker, so
both the trim in force and the trim sent are needed. We keep them as two
slots: a new trim goes into the slot that the port's last echo does not
name, and the mirror advance takes the slot that it names, so nothing is
copied when the port adopts a trim. A service reads the mirror row for the
mirror step, the base row a cycle later for the trim and the seconds, the
mirror row again at the error for the step planner, and the loop row at the
error for the loop stage. It writes the mirror row when the mirror is
stored, and the seconds a cycle later from a 10-bit register that also feeds
the planner. The loop stage writes the loop row and keeps the new integral
in a 24-bit register, because the trim stage needs it in the next cycle. The
trim stage writes one trim slot through the write mask.

A register file has no reset, so each port keeps a state-valid flip-flop,
cleared by the core reset and by the port's reset, which a restart of the
port's time logic also raises. The first marker after a reset does not read
its rows. It starts from zero, writes the whole base row and clears the
loop row at its span step, so nothing from an earlier life of the port is
read again. A marker without the first-marker flag from a port without valid
state is dropped, because its mirror cannot be rebuilt, and the port's time
logic is restarted. That happens only when a port or core reset falls and
rises while the port's clock is stopped, which the counter does not see.

The register file returns undefined data for a read of the row written at
the same edge, and the sequence never does that. Within a service each row
is read and written on different steps. Every write of a service is done by
its trim stage, two cycles after the error, and the next service can start
at the loop stage but reads only the mirror row by then, which the trim
stage never writes. This holds even for two markers of one port back to
back, which never come closer than about 236 cycles anyway. Assertions
check one write a cycle and no read of a row at the edge that writes it.

Flip-flops keep what other units see every cycle or what changes between
markers: the filtered error (``PORT_PHASE_ERR``), lock and acquisition,
outstanding steps and the step plan, the mirror's epoch and echo bits, the
marker queue and the clock-alive detector. Synthesized alone by the
synthesis step of ``make pnr-elt_port_time_core``, the core half has 822
flip-flops and 4,798 cells beside the macro (82.4 um2), against 1,250
flip-flops and 5,637 cells before, and its area with the macro is 771.4 um2
against 878.9 um2. It is still over its share of 2,200 cells and 600
flip-flops. The step buffer
holds the five step words that every port is sent, because a port may take
each word in a different cycle.

=====================================================  ==========
Storage (four ports)                                   Flip-flops
=====================================================  ==========
mirror epoch and echoes                                        24
loop filter                                                    96
row write-back (seconds, integral, write flags)                36
lock, acquisition, step, link and restart state               126
marker sequencer (capture, accumulator, feed-forward)         190
step buffer and plan operands                                 168
PHC step adds, one copy                                        44
clock-alive detector                                          146
=====================================================  ==========

A large error, after reset or a clock stop, is removed by a port-only step.
A port is acquired below 100 ns and locked once the filtered error has stayed
under 0.75 ns for 32 markers. It loses lock above 1.25 ns or when the
clock-alive detector below sees its clock falter. No port is made acquired
while a step is pending, and an acquisition that a step interrupts starts
again from the new PHC time and epoch.

Clock-alive detector
~~~~~~~~~~~~~~~~~~~~

Markers are 236 core cycles apart, far too sparse to notice a stopped clock
quickly, and while a stopped port is still included its frozen watermark
holds back release for every port. So the port half also flips an alive bit
every 4 MAC cycles, on a reset of its own that only the port and core resets
drive, and a bit synchronizer brings it into the core. A change arrives
every 3.7 core cycles, give or take the synchronizer's cycle.

The detector (``elt_port_time_alive``) keeps, per port, the number of core
cycles since the last change and the number of changes in the current
window. The windows are 64 core cycles long and shared by all ports, and a
full one holds 17.4 changes at the nominal clocks. We judge a window at the
end of each of its halves, over that half and the one before, which needs
two 4-bit counts per port and halves the wait for a verdict. A port is
judged on three things:

- a gap of 8 cycles without a change clears its lock at once, which catches
  any pause of 21 ns or more while the port stays acquired;
- a gap of ``TIMEOUT_BOUND`` cycles (held between 16 and 255) times it out;
- a window that ends with 15 changes or fewer clears its lock, and one with
  12 or fewer (three quarters of nominal) times it out;
- a lag of ``TIMEOUT_BOUND`` plus two cycles (the bound capped at 56) times
  it out.

The window count is what catches a clock that runs in bursts. A port that
runs 8 cycles and pauses 25 ns never shows a gap near the bound, but it
delivers under half its changes and is out within about 60 cycles, once the
bursts fill half a window. Until then its frozen share of time holds back
release like a stopped port, so the sooner the better. The count also
bounds a plain stop whatever the bound is, to 56 cycles. A port is judged
only on windows it was out of reset for all of. A timed-out port comes back only once a window has been full
again, so a bursty clock cannot slip back in on a lucky marker. The marker
count remains as a backstop: no marker for 15 full windows of 64 cycles
(896 to 960 cycles) also times the port out.

Neither the gap nor the window catches a clock that runs most of the time
and pauses briefly and often. Take 70 MAC cycles running and 25 ns stopped.
No gap comes near the bound, every window holds 13 changes or more, and the
port falls about 90 ns further behind every marker period, which holds back
release for every port until the marker error finally drops it. So we also
count the port's lag. An 11-bit signed count per port, in 1/16 core cycle,
goes up by one cycle every cycle and down by 3.6864 cycles (59/16) at every
change. It sits within about three cycles of zero for a live port, because
of the flip phase and the synchronizer, and every window end moves it 1/16
cycle towards zero, which takes out the drift of a port 100 ppm off and of
the rounded credit. The port is timed out once the lag reaches the bound
plus two cycles. A plain stop adds to the lag and the gap alike, and the
lag starts the stop below zero, so the gap still times a stop out first and
the bound keeps its meaning. The pattern above is timed out at its third
pause, and no pattern keeps an included port more than the bound plus six
cycles behind. The count restarts from zero after every timeout.

A timeout clears the port's acquisition and lock, and stops any step words
still going down to it. A step that had already gone down is a hazard,
though. The port still holds it, and once the clock runs again it applies
the step when its time reaches T, by which time the one shared copy of the
step's add in the core half may belong to a later step. We don't try to
track that. A port timed out with a step outstanding has its time logic
restarted instead: about seven windows later, once the merger has certainly
drained and closed the port, the core half asserts ``restart`` towards the
port half, which resets the counter, the step banks and both handshakes as
a port reset would. The restart is held until the alive bit moves, so the
reset synchronizer always sees it on a running clock. The port then comes
back from its first marker through a port-only step, like a port out of
reset. Its TX and RX stamp units are not reset and its streams stay open,
but the event writer stops with the counter (below), and what the stamp
units give meanwhile is counted as lost. The port is excluded anyway.

The same hazard comes from a port that leaves a step's wait set with the
step already down, by a disable or an error over 100 ns. Its clock runs, so
it applies the step at T and normally echoes it before the step completes
for the other ports, and the mirror takes the step as usual. If the host
requests the next PHC step first, the add that the echo would use is
overwritten, so the core half forgets the old step and restarts that port's
time logic the same way. A port-only step never meets this, because its
copy is only replaced once its port has echoed it or been reset.

The counter is cleared on the event writer's own reset edge, not when a
port or core reset falls, and leaves reset at the edge the writer does. The
writer's reset is asserted synchronously, two edges after the reset falls,
so in those two edges the stamp units still see valid local time, and a
frontier of cleared time never reaches a running writer. The rest of the
port half (handshakes, trim, step and flags) is reset at once, and the
first-marker flag goes with the counter.

A restart must stop the writer as well, because it clears the counter. A
port whose clock stops during a step is restarted while the clock is
stopped, and if the restart cleared the counter at once, the writer would
write the cleared time (epoch 0, second 1023 on RX after the ingress borrow)
as a watermark at the first edge after the clock runs again. So the port
half makes the writer's reset itself. The restart is caught at once by an
asynchronous synchronizer, even on a stopped clock, and goes with the port
and core resets into a synchronously asserted one, so the writer and the
counter stop two edges after the clock runs, exactly as for a port reset,
and stay stopped at least two edges however short the restart is. The
stamp units and the alive bit stay on the port group's stamp reset. The
alive bit must, because the core half releases the restart only when it
moves. The stamp units keep stamping, and the writer counts what they give
while it is stopped, just as the events of a port reset are counted.

This breaks the rule that resets from one source share a synchronizer, and
we accept that. An AND of the stamp reset and a synchronized restart would
share it, but synthesis warns that the AND can pulse when one input rises
as the other falls, and it left the port clock less margin. With two
synchronizers the writer may stop or start one edge apart from the stamp
units at a port reset. An event then offered to a stopped writer is counted
as lost, and a writer running one edge longer sees valid time, because the
counter is on its reset. This costs two flip-flops a port instead of the 49
of a held frontier copy.

The port half tells its port unit whether its time can be used. Its output
``time_valid`` falls with the port reset, the core reset or a restart, and
rises in the cycle a step sent after that lands, or at the port's first lock
when it was acquired with no step. While it is low, the port unit must
leave one-step Syncs unchanged and mark no RX sideband valid.

The floor of 16 cycles is the largest normal gap (3.7 cycles plus the
synchronizer's spread) with a wide margin. A low bound matters, because the
other ports' events wait for as long as a stopped port stays included. The
specification gives the latencies up to which a stop costs them nothing.

Port data path
--------------

Everything on the port side is built around one idea: a stamp is formed once
per frame, from local time in the cycle the frame meets the MAC, and every
later use reads that copy. The TX and RX streams pass the port on wires, with
no register stage and no stall.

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
with a borrow. Plain ripples through 23 and 38 bits came within a few
picoseconds of the port clock, so the increments are cut into 8-bit groups
whose carries come from all-ones checks, and the fraction's carry only
selects between two sums of the low nanoseconds. The result is registered
once, as its complement, as the stamp of both event slots. Unregistered, it
is also the TX frontier, because a frame starting in that cycle would get
exactly that stamp. In builds with the one-step engine the port takes the
SOF slot's stamp from the engine's copy instead (see below), which is loaded
at the same edge, so the event register serves the decision slot alone.
Driving both slots from one register costs a buffer a bit at the port's
boundary, because synthesis keeps the port apart.

The event register holds copies of the stream (the frame IDs and flags) as
well as the stamp, and we tried giving the events in the handshake cycle
without it. The event writer's control then starts from the port inputs
(``decision`` and ``tx_mac_ready``, with their 30% input budget) instead of
from flip-flops, and misses the port clock by about 0.35 ns, so the register
stays.

The one-step engine sits on the wires from ``tx_client`` to ``tx_mac``. It
counts beats, keeps two flags (the frame still matches, and which
encapsulation) and, in the SOF cycle, copies the whole SOF stamp with its
epoch and 38 high bits of seconds through one clock gate, straight from the
TX stamp unit's adder. The copy is loaded only when the TX stamp unit stamps
the SOF, and a flag says so. The same copy is the stamp of the SOF event,
and an assertion in the port checks it against the TX event register. The
rewrite flag also needs ``time_valid`` from the port half of the time unit, which is
low from a reset or restart of the port's time logic until a step sent after
it has been applied or the port has locked. In that time
local time counts up from zero, and a Sync that starts then passes unchanged
rather than leave with an originTimestamp near 0 s. Since the stamp and the
decision to rewrite are taken once, in one cycle, a frame is either rewritten
with its own SOF stamp throughout or passed unchanged, whatever resets come
while it passes. Every patched byte is a function of the beat count, the two
flags, the stamp copy and at most one bit or nibble of the same beat:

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

The RX stamp unit passes ``rx_mac`` to ``rx_client`` on wires. At the SOF it
loads one copy of local time minus the ingress latency (epoch, 48-bit seconds,
nanoseconds, sub-ns and lock), through a clock gate, and the sideband of the
last beat reads that copy. A frame of a single beat ends in its SOF cycle,
before the copy is loaded, and gets no sideband. No Ethernet frame is that
short, and taking its sideband from the subtractor would cost an 87-bit
multiplexer on the output. The parser runs on the beats the unit passes, with
the same beat count and match flags as the one-step engine, and raises the
event one cycle after the beat that holds sequenceId, from which it keeps the
16 bits of sequenceId. An earlier version registered the whole stream (75
flip-flops) so that the sequenceId could be read from that register and the
one-beat frame had its stamp. The RX frontier is local time minus the ingress
latency, taken straight from the subtractor, except while a frame that can
still give an event is in flight, when it is the copy. The port half clears
local time on the event writer's own reset edge (see Port time transfer), so
the frontier never shows the cleared time (epoch 0, second 1023 after the
ingress borrow) to a writer that still runs, and no second copy of the
frontier is kept. An earlier version cleared local time as soon as the reset
fell and kept such a copy, 49 flip-flops a port. Another flag, set at
the SOF, says whether ``time_valid`` was high then, and only that flag gives
the sideband. Events are made either way, because the log marks a stamp taken
before the port has locked again.

RX has no ready, so after a port reset the unit cannot hold the MAC off while
its stream opens. It follows frame boundaries at ``rx_mac`` with one flag that
runs through the port reset, and a second flag, cleared by the port reset,
says whether the current frame passes. A frame passes only if the stream was
open at its first beat, so a frame that began during the reset or in the two
cycles before the stream opens is dropped up to its tlast instead of reaching
the client without its header. The boundary flag is reset only when the port
and the core are both in reset, and then to "inside a frame", because nothing
tells us where ``rx_mac`` is at that point. A core reset alone leaves both
flags alone. Without RX stamping the same two flags gate the wires from
``rx_mac`` to ``rx_client``.

Beat counts and match flags in all three units are reset by the port reset
alone, because the streams keep flowing through a core reset. Stamps and
events need ``PORT_CTRL.enable``, which the core reset clears at once, so
nothing is stamped until the host turns the port back on, and the RX unit
also drops the stamp of the frame in flight. Without the one-step engine the
TX wires carry the stream unchanged.

Event streams and the merger
----------------------------

Each port has a TX stream and, with RX stamping, an RX stream. One latency
is added to every event of a stream, so a stream is in time order, but TX and
RX of one port are not in order with each other (a TX stamp is in the
future, an RX stamp in the past).

A port's two streams cross into the core clock through register files, with
one writer in the port clock and one reader in the core clock. An entry
keeps the whole capture, 87 bits with its tag and payload, so there are no
base entries, no delta coding and no rebuild on the read side. We give each
stream 32 rows in a register file of its own, each built from two 32x46
macros side by side. One register file of 64 rows for both streams would
take two 64x64 macros and leave a third of their bits unused, and four
32x46 macros are 330 um2 against 459 um2. Each stream keeps its own pair of
Gray pointers, reset by the core reset only as before. The write pointer is
published a port cycle after its row is written, so the read side never
reads a row at the edge that writes it. At 32 entries a stream holds about
twice what the envelope's edge needs (see the specification's lossless
envelope), where the 16 entries of flip-flops before had none to spare.

Each stream's register file has a write port of its own, so the writer
writes a TX and an RX entry in the same cycle when both come. The TX stamp
unit can give two events in a cycle (a decision in the next frame's SOF
cycle), so the TX side holds one event, and its order of writes is the held
event, a new event, a loss entry and last a watermark. The RX side writes
an RX event in the cycle it arrives. Decisions can bunch up behind a SOF
when their delays after their own SOFs differ, so a run of TX events in
consecutive cycles is possible well within the line rate on average, and
the hold then drains one event a cycle as they come. The two events of one
cycle share the first lane's stamp, so the hold loads the stamp that is
written at once and chooses only the payload. The held TX event is still
written ahead of the restart, during a port reset or after it if the FIFO
is full until then, because it was taken before the reset. When a stream
has been idle for 2 MAC cycles and its writer sees no event in its FIFO, the writer adds a
watermark with the stream's frontier, the lowest time it can still
produce. Watermarks never go behind waiting events, because such a watermark cannot be used
early, and at full load it would only take space from events. Marks alone
are fine, since the reader takes them at once, so we count the marks written
since the last event and compare that with the FIFO level the writer sees.
The count stops at 3, the most marks that may be queued, because a level of
3 or more allows no mark whatever the count.
An event that finds the FIFO full is dropped and counted, and the count
follows as a loss entry.

The reader has one read port for both streams, which returns a row the
cycle after its address on the read data of the stream that was read, and
keeps the TX and RX heads, their next possible times and the pre-merge
between them. Each cycle it uses the entry on the
read data and asks for the next row of the stream whose head will be empty,
both taking turns, or else of the stream the pre-merge takes first. So a
stream whose head leaves every cycle is refilled every cycle, and the next
entry waits in the register file, not in a copy. The next possible time is
the head's key while there is a head and the last used mark or event
otherwise, in one register, so the pre-merge compares stream times straight
from flip-flops. A mark below it is read but not used, so a stream's time
never goes back even if a watermark does. Because only one entry arrives a
cycle, the reader needs one decoder and one epoch check for both streams.
The two read data are not joined into one, so each stream's registers load
from their own register file's outputs, and each stream compares its own
read data with its own next time. Only the tag, the epoch and the loss
count pass through a stream select.

The read pointer is kept in Gray code alone and decoded for the address.
A row request is granted when the stream holds an entry beyond the one
being popped, which the reader and the FIFO both take from the fill seen
at the start of the cycle, so the late pop only selects between two ready
bits. A stream's full flag is the top bit of its registered level, which
never exceeds the depth.

That compare is only meaningful within 8 epochs and 512 s, and a stream
that restarts counts local time from epoch 0 and second 0 until the
port-only step lands. With the PHC in epochs 8 to 15, or in epoch 0 at low
seconds of 513 or more, every later watermark would be judged below the
restart's time, and the stale time would stand as the frontier of the
included port. So each stream keeps a base flag, which a restart clears, as
does a closed port that is not acquired (it may have missed steps, or have
been stopped for minutes). Without a base the reader loads every live entry
into the next-time register whatever it compares as, and the pre-merge does
not include the port. The first live entry used while the port is acquired
sets the base. After a restart a guard flag per stream also asks for the
stream's FIFO to have been seen empty while the port was acquired, because
entries written before the step carry local time and can still be queued
when the acquisition arrives. The acquisition comes from a marker sent after
the step, and its handshake and error sequence take longer than such an
entry takes to show in the FIFO, so the entry after the empty FIFO carries
PHC time.

Rebuilding the bases delays the inclusion by a few cycles, and an event
read in that time would be dropped although it was stamped after the
acquisition. So while the port is acquired, no step is pending and a base
is missing or was set in the previous cycle, a live event stays in its
FIFO and is read again. One flag per port covers the cycle in which the
pre-merge sees the second base and moves to joining. An event still there
once the port has its bases and is not included is dropped as before.

A per-port pre-merge moves the smaller of the TX and RX heads into the
port's successor slot once it is not above the other stream's next possible
time, which is that stream's head, or its frontier when it has no head. So a
TX SOF stamped 100 ns ahead waits until the RX watermark has passed it.
Without RX stamping the TX stream feeds the successor slot alone. The
pre-merge's choice steers the row request in the same cycle, so its
comparator splits the 34-bit fine time into four groups of 9 bits that
ripple side by side, and the highest unequal group decides. A plain compare
was mapped as one ripple chain of about 1 ns. While a port drains after its
exclusion, a stream stays undrained until its head and FIFO are first seen
empty together, and the undrained streams are merged just as in an open
port. An empty head then stands for the stream's next time, so a TX event
never goes ahead of an older RX event that is still on its way from the
register file. An earlier version let the other stream go after a fixed
wait of three cycles instead, which lost such an event whenever the read
took longer. A port closed for a lost acquisition or a disable keeps both
streams undrained for the first 32 cycles of its drain (``LateCycles``),
even while they are empty. The merger sees a disable up to 32.5 ns before
the port does, so an event stamped in that window reached an empty FIFO
after the stream had been seen empty, was released after a later record of
another port and was dropped below it. A timed-out or reset port stamps
nothing more and drains as before.

The four port sources then meet in a registered precedence matrix, one bit
per pair of port heads. The smallest head is the one whose row is all set,
and it leaves once it is not above the frontier of any gating port (the
lower of that port's two stream times). Each successor is compared in advance
with the other three heads and with the other successors (twelve and six
comparators), so the matrix is right after any mix of pops and fills in one
cycle, and the release loop is a row AND and a multiplexer. A port's
frontier is formed in the pre-merge from the streams' registers without a
register of its own, through the pre-merge's stream comparator. The release
registers the four port frontiers as narrowed keys (156 flip-flops) and
forms their minimum from all six pairs behind those registers, in the same
cycle as the eligibility bits that compare it with the heads and successors,
so the check sees a frontier two cycles late. We register in front of the
minimum rather than behind it because the stream comparator and a pair
comparator in a row left too little margin on the core clock. A register
behind the minimum as well would put the check a cycle later and add a core
cycle to the release overhead. The six pairs use the plain compare and the
eligibility compares behind them the grouped one (four groups that ripple
side by side), because with plain compares in both the eligibility bits
kept too little margin.
Seeing the frontier late is safe because a frontier only grows while its port gates (an entry of
a dead epoch is read without moving it, see below), and a port
that starts to gate holds release for three cycles. A port's successor is left out of
its frontier, since it is compared with every head before it can become one.
With several busy ports this sustains one record per core cycle. One port
alone gets less, because its own late frontier holds back its next head.

Comparisons use a narrowed key: the epoch modulo 16, the parity of the
second and the time within the second (35 bits in all). That is exact while
the two records are less than a second apart within an epoch. Anything below
the last released record is dropped in the successor slot, and events of a
dead epoch are dropped when the reader uses them, so what reaches the
matrix always lies just above the last released record. The frame ID and flags ride along
but take part in no comparison.

The last released key is refreshed only when a record is released, so on an
idle log it ages while the ports' watermarks move on. After eight steps it
compares as later than live records, and within an epoch a record more than
a second after it compares as below it (0.2 s into the next second is below
0.1 s, for example). The output therefore drops the key (``last_valid`` low)
once the PHC has passed a second boundary or a step since the release and
512 core cycles have gone by. By then nothing below the key can arrive: an
included port's entries never fall below a released key, and a closing
port's late entries come within its 256-cycle drain. Until then every live
record lies less than a second from the key, so the comparison is exact.
This costs a 10-bit age count and one flag in the output. With the key
dropped, the successor slot and the order check compare nothing, and an
inclusion record is put in line at its port's own frontier, as after a core
reset, while it is still written at the time of the last record written.

The reader judges an event's epoch before it becomes a head, from the
capture on the read data, and drops a dead event when it uses it. A dead
mark is read without loading the next-time register, which is the stream's
frontier. A dead head that was loaded first and dropped a cycle later would
leave its time in the frontier until the next entry. Two epochs back that
only holds release, but eight or more back it compares as later modulo 16
and can let release pass events still in the FIFO.

The port owns inclusion, because every cause of exclusion (clock-alive
timeout, port reset, loss of acquisition, disable) belongs to the port. Closing a port
closes both its streams. What is queued drains in order, and the exclusion
record goes last through the successor slot. The port stops gating, but it
keeps holding release back (``holding``) with the frontier of its undrained
streams, because a queued entry reaches the matrix several cycles after the
FIFO shows it. Without this, another port's slightly later record could
leave first, and the queued entry would then be dropped below the last
released record. A drained stream drops out of the frontier, which matters for a
port whose clock stops with TX entries queued and an empty RX stream. Under
per-stream gating the frozen RX frontier would hold the TX entries, and
with them every port, for the whole outage. Holding starts only with gating,
so the release's three-cycle hold at a gating start still covers it. A port
comes back on a fresh acquisition only. Its frontier gates at once, and its
inclusion record waits in key order at the last released time. Events below
that time are lost.

A record released while the port time core reports its port unlocked
(``port_locked`` low) is marked unlocked as it leaves the matrix, so records
of a port whose clock-alive detector has seen a shortfall carry the flag at
once, before the port's next marker.

The released record is not registered in the release. The matrix's
multiplexer writes it straight into a three-entry queue in the cycle of the
pop, and the queue entry is the only copy of a record until the packer takes
it. Each entry is read twice. As the lookahead it is checked against the last
released key, the extension finds the 48-bit seconds nearest the PHC seconds
of the record's epoch, and the compaction compares the result with the record
written just before it (the queue head, if that is written in the same cycle,
else the previous written record). A record below the last released key is
taken and dropped there, and counted as lost like a stale event. The high
seconds, the 24-bit delta, the compaction bit and the ``at_last`` mark go into
registers (64 flip-flops). In the next cycle the write stage forms the 8 or
16-byte record from the head entry and those registers, and the packer takes
it straight into its word image. The queue pointers are one-hot, so both
reads are AND-OR trees with no decoded select on the lookahead path. That
keeps the compaction fast enough to take its base from the head entry, and
the capture needs no second copy in the write stage.

The last released key is loaded by the lookahead. In a steady flow the
lookahead takes a record in the cycle after its pop. While the lookahead
waits (a settling extension, a next-epoch record, a gap) the key lags by the
records in the queue. The records are checked in queue order, so each is
still compared with the last kept record before it, and a late successor
that the pre-merge lets through is dropped with the same count.

An entry is thus held for two cycles, and the matrix is let go a cycle ahead
by a registered credit that counts the entries freed in the same cycle and
the next. Two entries carry one record per cycle, and the third keeps release
going while a gap record holds the lookahead back for a cycle. With two
entries every gap record would cost two cycles of release, and under full
load with one port losing events the other ports' event FIFOs would overflow
at the edge of the lossless envelope. A settling extension stops release
within two cycles.

Inclusion records, and exclusion records that fall below the last released
key, are marked ``at_last`` and skip the extension. The write stage gives
them the full 48-bit time of the last record written, which the compaction
keeps anyway, so they are right however many steps passed while the log was
idle. Only events are judged stale, dropped and counted as lost.

The lookahead's extension and compaction share one cycle, so the compaction
is built to be short. It is worked out against both possible bases, and the
log's room picks one at the end. The head is the base when it is written in
this cycle and not marked ``at_last``, else the previous written record,
which an ``at_last`` record leaves as it is. With the select in front of one
compaction, the path missed the core clock by 20 ps in the extended build
(``make synth``).
Within a second the delta is the difference of the low 24 bits of the two
times, and the bits above must be equal, or one apart when the low
difference borrows. Across a second boundary the delta is the new time plus
what is left of the base's second, which fits only for a base in the last
2^24 sixteenths of a nanosecond of its second, so again only 24 bits are
added. A plain 35-bit subtraction there was mapped as one carry chain of
about 2 ns.

The previous epoch's seconds are a 48-bit subtraction split over two cycles,
and the lookahead waits while they settle after a step or a second rollover.
Records are compacted to 8 bytes when the epoch is unchanged and the delta
from the previous record fits in 24 bits of 1/16 ns. Losses of every kind are
reported by one gap record, which carries the time of the last record written
so that it never moves log time. A gap goes before the lookahead when one is
ready, and otherwise when the losses have waited 16 cycles (see Gap records
in the specification). Two-step captures leave from the write stage and go to
the port's completion FIFO in the register block. The readers register their
loss terms (the flags and the count of a loss entry) and the output adds them
straight into the pending and total counts, as a tree of pairs, because a
running sum put eight adders in a row behind the readers. Summing the readers' losses
before the register put the whole read path in front of the adder, which was
left with under 100 ps of slack in the extended build. A flag per reader
tells the gap decision that a loss is on its way, so a gap record is never
offered with a count of zero.

Log buffer and DMA
------------------

The log buffer is one single-port RAM of 512 words of 256 bits behind the RAM
wrapper. On ASAP7 the wrapper builds it from two fakeram7_256x256 macros,
because the platform has no 16 KB macro and its macros have no write mask. A
packer collects records into the current word and writes whole words, in the
cycle the word's last qword arrives. The arriving record's qwords come
straight from the record, and the earlier ones from an image of the first
three qword slots, so the image is 192 bits rather than the whole word. A
partly filled word that was flushed is written again, whole, when more
records arrive. Those three slots must stay for that rewrite: without a write
mask the word can only be written whole, and reading the flushed qwords back
would take the RAM port from the DMA and need a register as wide as the
slots. The packer has priority over the DMA at the RAM port.

The DMA engine writes INCR bursts of up to 64 beats of 128 bits, never across
a 4 KB boundary or the ring end, with up to 16 bursts outstanding. At the
target the log carries about 2.7 GB/s, so with 2 us of write latency about
5.5 KB is in flight, which short bursts could not cover. Buffer space is freed
only by an OKAY response, so an SLVERR or DECERR halts the channel with
nothing lost. The producer pointer is written back only after every burst
below it has been answered.

The log buffer logic and DMA keep 910 flip-flops against a budget of 500, and
the table gives what they hold. The packer image and the W hold register are
the largest. The image is explained above. The hold register is needed because
the RAM macros give read data for one cycle only and a stalled W beat must
stay put. The AW address is a register because it must hold still while AW
waits, and the failing address is a copy because it must survive a restart and
any later write to RING_BASE or WB_ADDR. The positions are qwords of the
32-bit free-running byte pointers that the host sees (``RING_WRPTR``, the
written-back pointer and the moderation's last signalled pointer), and the
moderation's age is as wide as ``MOD_TIMER``. A burst queue entry keeps only
its length, modulo 128, because bursts are contiguous in the log.

====================================================  ==========
Storage                                               Flip-flops
====================================================  ==========
packer image (three qword slots)                             192
packer positions, idle count and flags                        36
W hold register (beat, strobes, last)                        133
reader cursor and fetched beat                                29
burst queue (16 lengths of 7 bits) and its pointers          131
AW address and length                                         72
failing address and response                                  66
issue, producer and written-back positions                    87
drain position, ring mask, burst limits, control              71
moderation pointers, age and outputs                          92
====================================================  ==========

Registers, reference and servo
------------------------------

The register block decodes the address and selects the read data in the setup
phase, into the one register that drives ``prdata``, so the wide read
multiplexer has a whole cycle and the slave needs no wait states. Most
settings are plain fields, one flip-flop a bit behind a clock gate per byte
lane, so that ``pstrb`` needs no hold multiplexer. They hold the complement,
because the library's flip-flops have only an inverted output and the
inverters then sit once on the shared write data. The time read shadow and the
epoch seconds of the completion rebuild hold the complement for the same
reason, so the three share one set of inverters on the PHC seconds. Registers
that only hold data (the time read shadow, the read data register and the
epoch seconds of the completion rebuild) have no reset.

The two-step completion FIFOs are read in place, with no copy of the head. One
arming bit and a port number keep the four-word read atomic: a TS_FRAME_ID
read of a port whose FIFO holds a capture arms it, the later words show the
head only while that port is armed, and the TS_SEC_HI read of the armed port
pops the head. A capture that arrives while the host reads an empty FIFO
therefore never meets the later words of that read. The arming read also
compares the head's 10-bit seconds with the reference seconds of its epoch and
keeps the result beside the reference's upper bits, which one datapath does
for all four ports. The later words only add -1, 0 or +1 to those bits,
because doing the whole rebuild behind the APB address in the setup phase
missed the clock. The read multiplexer takes the addressed port's settings,
status and completion head first and the word after, so the four ports share
one word multiplexer.

The register block keeps 2,625 flip-flops against its budget of 2,300, and the
table gives what they hold. Every field is stored at the width the register
map gives it. The PHC takes the step, time and slew values only when they are
loaded, so its copies cannot stand in for those fields. A completion entry
keeps only what the host reads (frame ID, epoch, 10-bit seconds, nanoseconds
and sub-nanoseconds, 80 bits), and its upper seconds are rebuilt rather than
stored. The rebuild needs the seconds of the previous epoch, and we keep them
in two registers that take turns by epoch parity. One register would do only
if it could see the seconds of the cycle before the epoch changed, which is a
second copy of them anyway. The addend base fraction is a copy of ADDEND_FRAC
because that register reads back what was written while the base changes only
on an ADDEND_INT write.

====================================================  ==========
Storage                                               Flip-flops
====================================================  ==========
plain RW fields (33)                                         772
completion entries (4 ports, 4 entries of 80 bits)         1,280
completion pointers and overflow (4 ports)                    28
port latencies, enable, load pacing, lock edges (4)          152
time read shadow                                              84
epoch seconds for the completion rebuild                      96
completion arming and upper seconds rebuild                   52
SET_NS, STEP_NS, SLEW_RATE, RING_LOG2                         74
addend base fraction                                          32
read data register and error                                  33
STATUS, irq, command pulses, DMA enable, ready                22
====================================================  ==========

The servo and the reference unit sit in the core clock beside the PHC. The
reference unit turns every reference pulse into an offset against the PHC and
the servo turns offsets into frequency words and steps. Both run rarely (a
sample at most every 10 us), so they are built for area, not speed.

The servo is a short program on two pieces of arithmetic: a shift-add
multiplier for the two gain products and one 45-bit adder for everything
else (integrator, clamps, rounding, average and the step value). The offset is
saturated to 32 bits before it reaches the multiplier and the gains are 24
bits, so a product takes 28 cycles and a whole update about 75. A product
beyond 44 bits is not saturated. Its top bits are forced so that it stays
far enough from zero for both clamps to treat it as a saturated one. The adder
takes two cycles per operation, because a 45-bit ripple add does not close at
360 MHz. The first cycle keeps only the carry out of the low half. The
operands do not change until the second cycle, which adds the high half on
that carry and the low half again beside it, so the low half is never
stored. The integrator and the holdover average keep 16
fraction bits below the frequency LSB, because one frequency LSB moves the
addend by only 0.18 of its LSB and an integrator rounded to whole LSBs would
stall. A step needs no multiply and leaves within ten cycles.

The reference unit keeps the next expected edge as PHC nanoseconds and moves
it on by the period whenever the PHC passes it, so the nearest edge is known
without a divide. The last edge is always one period earlier, because a
period change restarts the search, so it is not stored. A capture is first
taken against the next edge and the period is added back when the last edge
is the nearer one. After a step it counts up from the start of the second,
one period per cycle. The pulse width is counted at 2.75 ns a core
cycle, 11 quarter nanoseconds against four times the minimum width, so that
no multiply is needed. A missing pulse is only judged when the next expected
edge passes, which saves a deadline register and its adder.

The periodic output keeps its own rise and fall times. The PHC's next-cycle
time comes straight from the accumulator's adder, so only two compares and
the output level use it, and the rise and fall times are moved on in the
following cycle from registered values.

Latency histograms
------------------

The extended build measures tick-to-trade latency per port and bins it in
hardware, so the latency analysts get distributions without a record per
order. The parts are small additions to the stamp units, one crossing per port
and a histogram unit (``elt_hist``) in the core. None of it exists in the
default and minimal builds: every piece sits under ``Cfg.HasHist``, and those
builds synthesize to the same figures as before.

.. code-block:: text

   RX stamp --sideband, sof_valid from beat 2--> order engine
                                                     |
                                          tuser.trigger on the SOF beat
                                                     v
   TX stamp: SOF stamp - trigger --> sample --> crossing (4 entries, RF)
                                                     |  port clock | core clock
                                                     v
   elt_hist: take one a cycle -> fetch (base) -> bin -> update bank A or B
                                                            |
                         APB window 0x600 <-- host reads of the frozen bank

Samples in the ports
~~~~~~~~~~~~~~~~~~~~

The RX stamp unit already holds the SOF stamp for the last beat's sideband,
so presenting it from the second beat on costs one gate (``sof_valid``). The
TX stamp unit registers the trigger with the SOF (its ns, sub-ns and two
seconds bits, and the epoch compare with local time done at once), then
subtracts it from the registered SOF stamp in the next cycle. A third cycle
adds a second where the seconds bits say the trigger came from the previous
second, sorts the sample by cause and clamps it to 28 bits. The sample is
written into the crossing at the second edge after the SOF. Its valid flags
are reset with the event flags, which fall two edges after the port reset, so
a SOF taken just before a port reset still gives its sample.
The two adds are 35 and 36 bits, one per 2.56 ns cycle.

Each port's crossing is a four-entry FIFO with Gray pointers whose entries sit
in a 32 x 46 register file written in the port clock and read in the core
clock. Both pointers are cleared by the core reset only, as for the event
FIFOs. A sample that finds it full is counted in the port clock, and the count
goes over later as an entry of its own, so no sample disappears without a
trace. The 16-bit loss count is clocked through a clock gate that opens only
when it counts or is sent, instead of holding its value through a
multiplexer. Gating the 3-bit pointers the same way saved nothing. The core side takes one entry per cycle in turn from the crossings that
have one, and four ports at line rate offer one every 2.42 cycles, so the
crossings only fill while the core cannot drain them.

Bins and statistics in register files
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank has two register files. The bins of all four ports are 256 words of
32 bits, kept two to a row in a 128 x 64 file, so a bin update writes its row
with the neighbour bin unchanged. The statistics are one 152-bit row per port
(BINNED, MIN, MAX and the 64-bit SUM) and one row per cause counter, 32 rows in
a 32 x 152 file (four 32 x 46 macros side by side, the shape the RAM wrapper
finds smallest). A binned sample touches
one bin row and its port's statistics row, and any other entry touches one
counter row, so every entry reads and writes at most one row of each file.
Keeping the statistics in the same bank as the bins is what makes a frozen
bank consistent: until a counter saturates, its BINNED equals the sum of its
bins.

An entry goes through three core stages after the crossing's read:

========  ==================================================================
Stage     Work
========  ==================================================================
fetch     crossing data arrives, offset from the port's base (29-bit sub)
bin       shift by k, pick the bin, read both rows of the active bank
update    rows arrive, add, compare and saturate, write both rows back
========  ==================================================================

The register file returns data a cycle after the read and is undefined for a
read of the row written at the same edge. Reading in the bin stage and
writing at the end of the update stage means the next entry's read meets this
entry's write at the same edge, so we keep the rows just written (216 bits)
and forward them when the next entry has the same bank and row. Two entries
apart, the write is a full edge before the read and the file has it. Four
ports arriving together give the same row only at distance four, while one
busy port gives it at distance one on its statistics row, and the unit bench
drives both (``hist.raw``, and bursts of one port under swaps in
``hist.back_to_back``).

We also tried dropping the 216 flip-flops by letting the next entry join the
write instead, so that the update stage adds both entries to the row it
writes. The swap defeats it. A swap taken at an edge sends the entry in the
bin stage to the new bank, so whether that entry may join is known only from
the APB setup phase, late in the cycle, and the adders of the update stage
then missed the core clock by about 230 ps in synthesis. Keeping a joined
entry in the old bank does not work either, because an entry can join on its
statistics row but not on its bin row, and its bin row would then be written
into the old bank at the edge at which the host may already read it. So the
rows just written stay in flip-flops.

In a cycle without an entry the update stage selects none of its three
sources (the rows just written, bank 0, bank 1, each with a select flip-flop
set in the bin stage) and adds nothing, so its new rows are zero. The clear writes those rows, and no zeroing multiplexer sits in
front of the banks.

The saturating adds take their saturation from the carry out of the low 28
bits and an all-ones check of the high bits, both available early, so the
update stage does not wait for a 64-bit carry before the saturation
multiplexer. The sum forms its high 36 bits and those bits plus one from the
row read, and the carry out of the low part picks one, so the two carry chains
run side by side.

Banks, swap and clear
~~~~~~~~~~~~~~~~~~~~~

The active bank's read and write ports belong to the update pipeline. The
frozen bank's read port belongs to the host and its write port to the clear,
so neither waits for the other and the host has no wait states: the read
address is the next value of ``HIST_ADDR``, so the row is on the file's
output when the ``HIST_DATA`` read is decoded, and its setup phase moves the
address on for the next read. Each of the seven words a row pair can give
(two bins, BINNED or a cause count, MIN, MAX and the two halves of SUM) has a
select per bank, built from registered state, so picking the bank, picking
the word and returning zero for the active bank or a bank being cleared is
one AND-OR after the read.

A swap is decided in the setup phase of its write. The entry in the bin stage
at that moment is already steered to the new bank, so the old bank's last
update is written a cycle before the first edge at which the host can read
it, and no forwarding is needed on the host side. The clear runs a counter
over the 128 bin rows, writing the statistics rows with the first 32. It
shares the write data of both banks with the updates and writes a row only in
a cycle without an update, so a clear under full load takes about 220 cycles
instead of 129. We
refuse a swap unless the frozen bank has been cleared since it was last
active, not only while the clear runs, because a bank that becomes active
must start from zero.

The register files have no reset. After a core reset both banks are cleared
at once, and entries taken meanwhile go to an 8-bit count in HIST_STATUS
instead of a bank. Settings stay in flip-flops because they have reset values
that the register model checks.

Registers
~~~~~~~~~

The register block decodes the 64-byte window at 0x600 and takes the read
value and the hit from ``elt_hist_regs`` inside the histogram unit, so the
window keeps the block's timing and error rules with a small change to the
block (two inputs and one branch of its read multiplexer). Its interrupt is registered in the slice and ORed into ``irq`` at
the top.

Area
~~~~

The unit and its crossings have a share of 2,500 cells outside the register
files in the extended build. The unit row comes from ``make synth`` (the
extended build's run). The parts come from a synthesis of the extended build
by the same script with every submodule kept apart, which is not a make
target, and sum to 4,319 because every boundary costs cells. The port rows
give the largest of the four ports.

==================================================  =====  ==========  ======
Part                                                Cells  Flip-flops  Macros
==================================================  =====  ==========  ======
``elt_hist``, extended build (``make synth``)       3,672         671      14
update pipeline, banks and host read (parts)        2,395         353      10
four crossings with synchronizers (parts)             988         168       4
register slice (parts)                                936         150       0
each ``elt_port``, extended build (``make synth``)  3,235         828       0
each ``elt_port``, default build (``make synth``)   2,961         749       0
==================================================  =====  ==========  ======

The unit is over its share by about 1,170 cells. Its macros are four 32 x 46
and one 128 x 64 per bank and one 32 x 46 per crossing, 1,539 um2 by their
Liberty areas, beside 532 um2 of cells. Its storage is the copy of the rows
just written that forwarding needs (216 flip-flops), the per-port base and
shift (132), the pipeline registers between the stages (about 115), the
crossings' pointers, synchronizers and loss counts (168) and the bank control.
Most of the logic beside it is multiplexing that two banks with separate ports
need, on the update side (with the forwarding) and on the host side, each 216
bits wide. Forming zero rows in the update stage for the clear, picking the
sum's high part by the low carry, selecting the host word in one AND-OR and
gating the clock of the crossings' loss counts took the unit from 3,879 to
3,672 cells, with four more flip-flops and the same macros. The four are
registered bank selects for the update stage. Without them the unit came to
3,552 cells, but the synthesis estimate of the layout, which adds wires and
the clock tree, left the update path only 30 ps, under the 100 ps margin. With
them that estimate keeps at least 120 ps everywhere in the design, and in the
same synthesis with every endpoint listed (not a make target) the unit's worst
path has 343 ps of slack at the core clock. We see no further large saving
without giving up one sample per cycle or reads without wait states, and the
forwarding copy stays for the reason given above.

The TX side adds about 270 cells and 79 flip-flops to each ``elt_port`` in the
extended build (the registered trigger, the difference and the cause), which
count against the port's share, not the unit's.

Area and timing
---------------

The default build must stay under 35,000 standard cells without the SRAM
macros, and each ``elt_port`` under 1,800 flip-flops, both as ``make synth``
reports them. The first complete synthesis of the main line, before the
servo, reference I/O, one-step engine and RX stamping existed, came to 84,692
cells, most of it in a merger that compared eight streams on full 48-bit
keys and held three copies of every record.

In this library a flip-flop has only an inverted output, so a stored bit
costs a flip-flop and usually an inverter, about 1.7 cells, and a bit with an
enable but no clock gate costs a multiplexer more. State is therefore about
half of the design, and every unit has a flip-flop budget beside its cell
share. The budgets leave room for about 12,000 flip-flops beside about 14,000
cells of logic. A unit over either figure must name the storage it keeps and
why, or be offset elsewhere in the same change.

=====================================================  ========  ===========
Part                                                   Cells     Flip-flops
=====================================================  ========  ===========
each ``elt_port`` (port half of the time unit, TX         2,000          450
stamp, one-step engine, RX stamp, their crossings)
merger, with its writers and event FIFOs                 13,500        6,300
port time core half with its shared datapath              2,200          600
registers, with the two-step completion FIFOs             3,200        2,300
PHC with rate, step and slew                              2,200          400
servo                                                     1,300
reference input and periodic output                       1,100
servo and reference together                                             450
log buffer logic and DMA, macros excluded                 2,400          500
total, default build                                     33,900       12,350
=====================================================  ========  ===========

The event entry storage is about 4,300 of the merger's flip-flops and the
completion entries about 1,300 of the registers'. Data registers have no
reset, only control state does, and a wide register with an enable is
written through the clock-gate wrapper.

A port (``elt_port``) comes to 755 flip-flops and 2,713 to 2,740 cells in
the default build and to 431 flip-flops and 1,739 to 1,755 cells in the
minimal build (``make synth``), so it is within the specification's 1,800
flip-flops but over its own budget of 450.
Most of its state is time that some stamp needs whole. The run with every
submodule kept apart shows where it is (774 flip-flops, mostly because 16
fraction bits that no stamp reads are only removed across the boundaries):

=================================================  ==========
Port storage (default build, parts run)            Flip-flops
=================================================  ==========
local time, its fraction lookahead, marker count          139
step waiting for T, with its flags                        103
trim in force and trim waiting for the marker              37
time link, both directions                                 52
settings crossing, source and destination copies           72
TX stamp: event stamp, lock, frame IDs, flags             119
one-step engine: SOF stamp copy, frame state               93
RX stamp: SOF stamp copy, PTP fields, frame state         126
synchronizers, resets, alive count, time flags             25
=================================================  ==========

The high seconds are held four times (the counter, the step, the one-step
copy and the RX copy, 152 flip-flops). Each copy belongs to a different
instant, and a step landing between a SOF and its patch or sideband would
otherwise mix two time bases, which is the fault the step design exists to
avoid. The TX event register cannot go, as the paragraph on TX stamping
explains. The settings word cannot be split over two loads either, because
the specification gives the settings' latency as that of one load.

Since storage cannot shrink, we made each stored bit cheaper. A register
that holds the same polarity as its input costs an inverter beside its
flip-flop, because the flip-flop has only an inverted output. The TX event
stamp, the one-step copy and the RX copy hold the complement of the stamp,
so the stamps reach the port's outputs and the patch multiplexers straight
from the flip-flops, and the one inversion on the input side is shared by
the two TX registers. With the synchronizer stages and the settings copy
changed the same way, and the SOF event reading the one-step copy, each port
lost about 250 cells in the default build (2,976 to 2,985 before, ``make
synth``), for four flip-flops more (the copy's epoch). Registers whose input
has no inverting form to take the complement, such as the frame IDs of the
TX events (straight from a port input) and the RX PTP fields (behind a
two-way select), gain nothing this way and hold the true value.

About 220 cells of each port are buffers at its boundary, where an input
passes unchanged to an output (the TX stream fields that the one-step engine
does not touch and the RX stream into the client side) or two outputs carry
one signal (the RX stamp on the sideband and in the event). They exist only
because synthesis keeps the port apart from the rest of the design.

The event entries live in register files, so the merger's flip-flops are
its pointers, stream heads, successors and the release and output stages.
Everything around them is lean: one copy of a record per stage, keys no
wider than the values that can meet, and wide registers written through the
clock-gate wrapper instead of enable multiplexers. The event writers and FIFOs belong to the merger, so
``make synth`` also prints each port's figure with its own writers and FIFOs
beside the ``elt_port`` row, and the merger's parts from a synthesis of the
merger alone with the parts kept apart. Those boundaries cost cells, so the
unit rows come from the whole-design run.

Both clocks must close at the slow corner in synthesis before layout, by
pipelining in the RTL. The paths pipelined from the start are the PHC and
port accumulators, the merger's release loop, the extension and delta
computation, the DMA's 4 KB and
ring-end split and the register read multiplexer.
