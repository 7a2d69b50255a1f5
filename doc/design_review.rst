Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked only from the requirements and the plan. They walked concrete cases
through it and reported the faults they could show. A second reading of the
fixed plan found six more cases (rows 16 to 21). After the first synthesis
the merger was changed to a per-port pre-merge of TX and RX and a
four-source release matrix on a narrowed key, and a reading of that change
found five more (rows 22 to 26). The area round that followed added a
clock-alive detector for each port, read the two-step completions in place
and gave every unit a flip-flop budget. A reading of that plan found rows 27
to 30, and a reading of the resulting specification, from the documents
alone, found rows 31 to 37. Rows 38 and 39 were found in the top-level
tests, from the difference between the events missing from the log and the
count in the gap records, row 40 by a pre-merge property bound into the
merger unit test, row 41 by a release assertion in the top-level tests, and
row 42 from a port that was never acquired again after repeated port resets.
After release 1.0 entry storage moved into register files and the latency
histograms were added in an extended build. A reading of that plan found
rows 43 to 51, rows 52 to 54 came from the trim range's limits, row 55 from a
merger unit test in Verilator, and row 56 from an assertion in a top-level
test. Rows 61 to 71 came from runs of the released block against the
specification, and a reading of the mend of row 70 and its unit test found
rows 72 to 74. Row 76 came from a run at the rate bounds, and a reading of
its mend, from the requirements, the specification and the plan, found rows
77 to 85. Row 86 came from a PHC unit test written for those rows.
Every row below held for the plan it was found in, and the plan was changed.
The last column names the test or run that covers the row. A row that names
a test that does not pass yet is listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - \#
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ``irq`` was STATUS OR INT_EN, so with every enable off a refused time
       write raised ``irq``.
     - high
     - ``irq`` is the registered OR over (STATUS AND INT_EN).
     - regs unit test (irq checked every cycle, enables off then one at a
       time), top test ``regs``
   * - 2
     - A slew start at 500 ppm grows the port error 0.33 ns per marker, and no
       power-of-two gain pair held 1.5 ns.
     - high
     - The trim feeds forward the PHC rate offset scaled by 0.9216, and the
       loop only tracks the port oscillator.
     - port time unit test (slew at the ceiling, frequency steps)
   * - 3
     - A step applied at each port's own marker spread the epoch change over
       700 ns and overflowed the early port's FIFO.
     - high
     - Steps are scheduled at PHC time T = now + 2 us and applied by every
       time base at T. Exclusion is judged by marker timeout.
     - PHC unit test, port time unit test (steps at every marker phase),
       event writer unit test (bursts at a step), top tests ``neg_step`` and
       ``rollover``
   * - 4
     - High seconds and epoch reached the port ahead of the step, so a
       one-step Sync or RX sideband could mix old and new seconds.
     - medium
     - High seconds and epoch travel with the step and switch at T.
     - port time unit test (steps), top tests ``onestep_rollover`` and
       ``rx_stamps`` (time writes under Sync and RX PTP traffic)
   * - 5
     - The UDP checksum was to be cleared only for one-step Syncs, but the
       flag arrives a beat after the checksum.
     - medium
     - Every UDP Sync has its checksum cleared.
     - top tests ``onestep`` and ``onestep_stall`` (two-step UDP Syncs,
       pauses and stalls between beats 5 and 6)
   * - 6
     - A gap record timed at the first lost record went backwards when the
       lost event was late.
     - high
     - Superseded by row 16.
     - merger unit test, top test ``clock_stop``
   * - 7
     - A port reset alone cleared one FIFO pointer and the read side released
       stale entries.
     - high
     - Both FIFO pointers are reset by the core reset only, and the writer
       is held off.
     - async FIFO unit test (port reset in mid-traffic), top test
       ``resets``
   * - 8
     - With one port link-down, a step waited for it forever and every later
       step was refused.
     - high
     - A step waits only for included ports.
     - PHC unit test (echoes of included ports only), port time unit test
   * - 9
     - The reference window applied before acquisition, so a reference 37 us
       off never locked.
     - high
     - Window checks only in locked and holdover.
     - reference unit not built yet
   * - 10
     - A marker that crossed a step was compared with the stepped PHC and the
       unstepped mirror, so the port looked 2 us off.
     - medium
     - The core half compares each marker in its own epoch.
     - port time unit test (steps at every marker phase)
   * - 11
     - The merger storage with its multiplexers took the total past 35,000
       cells.
     - high
     - Delta-coded entries through per-entry clock gates, one shared datapath
       for the port time core halves.
     - ``make synth``
   * - 12
     - A tournament cannot close the pop-to-select loop at 360 MHz, and two
       cycles per record is below the load.
     - high
     - Registered precedence matrix, successor read a cycle ahead.
     - merger unit test (sustained rate), ``make synth`` timing
   * - 13
     - The 1.5 to 2 ns band was flagged as locked, and 16 markers did not
       sweep the detection phase.
     - high
     - Lock below 0.75 ns for 32 markers, loss above 1.25 ns, average over
       at least 21 markers.
     - port time unit test (worst error while locked), top test
       ``accuracy``
   * - 14
     - The release overhead was 70 ns, and the latency fields allowed twice
       what a 16-entry FIFO covers.
     - medium
     - The specification states the lossless envelope and its calculation.
     - merger unit test (sustained rate), top test ``audit``
   * - 15
     - Line-rate RX PTP traffic needs 1.24 records per cycle.
     - medium
     - The lossless capacity assumes at most one RX frame in four is a PTP
       event.
     - top tests ``audit_rx`` (RX PTP in one frame in four, no loss)
       and ``rx_flood`` (losses counted in gap records)
   * - 16
     - A gap record for an excluded port's event took that event's future
       time (10,100 ns while 9,935 ns was waiting), so log time either went
       back or healthy events were dropped. After a port reset the lost
       event could even extend into the wrong 1,024 s window.
     - high
     - A gap record takes the epoch and time of the last released record.
     - merger unit test, top test ``clock_stop``
   * - 17
     - A port included while a +1 s step was pending never received the
       step, stayed in epoch 0, held back every epoch 1 record and never
       echoed, so all later steps were refused.
     - high
     - No port is made acquired while a step is pending, and an acquisition
       interrupted by a step restarts from the new PHC time.
     - port time unit test (port not acquired during a step)
   * - 18
     - Idle watermarks every 4 cycles, queued behind waiting events, took
       about 30 FIFO entries at the target load where 16 exist.
     - high
     - A watermark is written only when the writer sees no event in its
       FIFO, with at most three marks unread.
     - merger unit test (sustained rate), event writer unit test, top test
       ``audit``
   * - 19
     - The port counted 10-bit seconds and took high seconds only with a
       step, so 1,024 s after the last step one-step and RX times were
       1,024 s wrong.
     - medium
     - The port increments its high seconds when its 10-bit seconds wrap.
     - port time unit test (seconds wrap), top test ``onestep_rollover``
       (Syncs across the wrap at 2048 s)
   * - 20
     - An asynchronous port reset a few picoseconds before a clock edge could
       leave the FIFO write pointer, which that reset does not clear, half
       updated.
     - high
     - The reset of the FIFO writer is asserted and released in step with
       the port clock.
     - assertion ``a_assert_follows`` in the reset synchronizer. The
       timing of the now synchronous reset is a sign-off check of the
       layout run, which has not been run. Zero-delay simulation cannot
       show the original fault.
   * - 21
     - A restarted port with 20 ns egress latency, against 100 ns on the
       others, stayed 80 ns behind the last released record under continuous
       traffic and was never included.
     - high
     - An acquired port's frontier holds back release at once, and the
       inclusion record follows when it passes the last released record.
     - merger unit test (return with a lower latency)
   * - 22
     - A port acquired while a step is pending, or on a marker from before
       the step, joins in the old epoch. Its frontier then holds back every
       record of the new epoch and the log stops with no gap record.
     - high
     - A port is acquired only on a marker in the PHC's current epoch and
       never while a step is pending, and the merger lets no port join while
       a step is pending.
     - port time unit test (port not acquired during a step), merger unit
       test (a port joining and leaving at full load, steps while ports
       rejoin), top test ``neg_step``
   * - 23
     - The matrix updated its pairs only on a pop. A fill of an empty port
       head in the cycle another port popped was compared with the popped
       head, and the pair released out of order.
     - high
     - Every successor is compared in advance with the other heads and the
       other successors (twelve and six comparators).
     - merger unit test (fills with pops and two fills in one cycle,
       counted, order checked), ``release_matrix`` model
   * - 24
     - With TX and RX merged per port, a stopped or reset port's TX entries
       sat behind its frozen RX frontier. Exclusion could not drain them, no
       exclusion record came and nothing was released for the whole outage.
     - critical
     - Exclusion closes both streams together. Their frontiers stop gating,
       the entries drain in order, and the exclusion record follows at the
       later of the port's last frontier and the last released record.
     - merger unit test (clock stop and port reset with TX entries queued
       and no RX event, one exclusion record each), top tests
       ``clock_stop`` and ``resets``
   * - 25
     - Watermarks after every 4 idle cycles, queued behind waiting TX
       events, took up to 30 entries of a 16-entry FIFO at the target load.
     - high
     - A watermark is written only when the writer sees no event in its
       FIFO, with at most three marks unread.
     - merger unit test (full load with no loss), top test ``audit``
   * - 26
     - A marker timeout did not clear acquisition, so a stopped or reset
       port was included again at once with a frozen frontier and blocked
       release.
     - critical
     - A timeout, a port reset and an exclusion each clear acquisition, and
       the merger includes a port only on an acquisition that starts after
       its exclusion.
     - merger unit test (timeout and disable with the acquired flag left
       set: no inclusion until acquired again, then exactly one),
       ``audit_messages`` model, top test ``clock_stop``
   * - 27
     - A detector that looked only at the time since a port's last toggle
       missed a clock running 8 cycles and pausing 25 ns. The port fell
       behind at 45% of the true rate, held back release for every port and
       stamped with the locked flag until its next marker.
     - high
     - The detector also counts toggle changes in a 64-cycle window. A
       shortfall clears the port's lock at once and a count far below
       nominal times the port out.
     - port time unit test (``port_time.alive``: pause, bursty clock),
       top tests ``pause_short``, ``clock_bursty`` and ``stop_lossless``
   * - 28
     - Setting crossings reduced to a destination copy and a load toggle lose
       loads that come in pairs. A driver that disables a port with its clock
       stopped, writes a new latency and enables it again flips the toggle
       twice, and the port keeps the old latency.
     - high
     - The setting crossings keep their two-copy handshake register.
     - top test ``comp_rewrite`` (latency rewritten while the port's clock
       is stopped and while the port is in reset), proof
       ``sync_handshake_prove``
   * - 29
     - A completion FIFO read in place without a shadow is not atomic. A
       driver reads TS_FRAME_ID of an empty FIFO, the merger pushes a
       capture, and the later words and the pop take the new capture, which
       the driver discards.
     - high
     - One arming bit, set by a TS_FRAME_ID read of a non-empty FIFO, gates
       the later words and the pop on TS_SEC_HI.
     - regs unit test (``test_ts_race``: pushes in every cycle of a read),
       top test ``ts_read_race``
   * - 30
     - The restructuring removed about 2,000 of 19,445 flip-flops, while at
       about 1.7 cells a stored bit the flip-flops alone were over 30,000
       cells, so the cell shares could not be met by it.
     - high
     - Every unit has a flip-flop budget beside its cell share.
     - ``make synth`` (every part against its share and budget)
   * - 31
     - A port disabled 500 ns after a +1 s step had reached it applied the
       step at its own T but was not waited for. A second step requested on
       STEP_DONE replaced the shared step copy, so on re-enabling the port
       its mirror was a second off and it locked with stamps a second off.
     - critical
     - A port that has not echoed a PHC step when the next one is requested
       has its time logic restarted, and a step echo counts only while the
       step is outstanding.
     - port time unit test (disable after a step, then a second step)
   * - 32
     - A clock running 70 MAC cycles and stopping 25 ns, repeated, cleared
       lock at every pause but was never timed out. It fell 91 ns behind per
       marker period and held back release by up to 195 ns, past what the
       event FIFOs of the running ports cover.
     - high
     - A lag count per port times the port out once it has lost about the
       bound in core cycles, and the lossless latencies for a pausing clock
       are stated.
     - port time unit test (the 70-cycle run and 25 ns stop pattern)
   * - 33
     - After a port reset with the port enabled, or a restart of its time
       logic, the port's time starts from 0 s while one-step Syncs are still
       rewritten, for about 2.7 us until the acquisition step.
     - high
     - The port half keeps a time-valid flag, set when a step sent after the
       reset lands or the port locks. Until then Syncs pass unchanged and RX
       sidebands are not valid.
     - one-step and RX stamp unit tests (time-valid windows inside frames),
       top tests ``ptp_resets`` and ``ptp_core_reset``
   * - 34
     - A SOF accepted in the last port cycle before a port reset seemed to
       be cleared with the TX stamping logic before it reached the event
       writer, uncounted.
     - medium
     - None needed in the design. The event registers take the writer's own
       delayed reset, and the specification now says so.
     - TX stamp and RX stamp unit tests (``reset_after_event``,
       ``reset_after_sequence``)
   * - 35
     - The specification said both that a core reset passes traffic
       unchanged and that a one-step Sync whose SOF came before the reset is
       rewritten whole.
     - medium
     - The core reset row states that a frame whose SOF came before the
       reset finishes as it began, and frames that start during the reset
       pass unchanged.
     - one-step unit test (core reset after every beat), top test
       ``sync_core_reset``
   * - 36
     - A capture pushed into an empty completion FIFO in the setup cycle of
       a TS_FRAME_ID read had no stated outcome.
     - medium
     - The frame ID, the arming and the seconds rebuild all take the FIFO as
       it was before the push.
     - regs unit test (``test_ts_race``, pushes in every cycle)
   * - 37
     - The 17-bit trim covers 1,526 ppm, while the servo clamp, a slew and a
       port 100 ppm off can ask for 1,624 ppm.
     - medium
     - The specification states the limit (PHC rate offset plus 100 ppm at
       most 1,526 ppm), past which ports lose lock and are stepped back.
     - none, a stated limit
   * - 38
     - A driver clears and sets ``PORT_CTRL.enable`` while port 1's clock is
       stopped. After the restart the port took the stale first load and ran
       disabled for 20 to 40 ns before the newest settings arrived, so a
       decision and an RX PTP frame it took then were neither logged nor
       counted (``comp_rewrite``, 511 missing against 509 counted).
     - high
     - A load that waits for a busy handshake marks the transfer in flight
       as superseded, and the port keeps its enable until the newest
       transfer has been acknowledged.
     - top tests ``enable_stopped`` and ``comp_rewrite``
   * - 39
     - An exclusion or inclusion record offered while the log buffer is full
       was counted as a lost event, so the gap records counted one more
       than the events lost (``resets``, core reset part, 8,453 counted
       against 8,452 missing). Events near an enable, which the testbench
       excused, had hidden it.
     - medium
     - Only event records that find the log buffer full are counted.
     - merger unit test (a port leaves and returns while the log buffer is
       full), top test ``resets``
   * - 40
     - A TX event two epochs back was loaded into the stream head and dropped
       a cycle later, and its time stayed in the stream frontier until the
       next entry, below records the port had already passed on (taken key
       epoch 3, frontier epoch 1). Eight or more epochs back the frontier
       compares as later modulo 16 and release can pass events still queued.
     - high
     - The readers judge an entry's epoch as it leaves the event FIFO. A
       dead event is dropped and counted there, and no dead entry moves the
       frontier. The specification states how far behind an open port's
       entries can be.
     - merger unit test (frames two and eight epochs back with the frontier
       watched), pre-merge property ``check_taken_below_next`` in
       simulation
   * - 41
     - A port reset clears local time at once, while the RX event writer
       runs on for two edges on its synchronized reset. In those edges the
       RX frontier was the cleared time minus the ingress latency (epoch 0,
       second 1023), and the writer sent it as a watermark (``step_reacq``,
       port 2 at 43.4 us and 72.8 us). After a step or across the epoch wrap
       such a value can compare as later and release records ahead of an RX
       event still to come.
     - medium
     - Local time is cleared on the event writer's own reset edge, so
       neither stamp unit shows cleared time as a frontier while its writer
       runs. (The first fix held the last valid frontier in the RX stamp
       unit, 49 flip-flops a port, and was replaced by this one.) An
       assertion checks that the watermark of a locked port goes back only
       on a step.
     - RX stamp unit test ``time_cleared``, top test ``step_reacq``
   * - 42
     - A port reset that arrives while a port-only step is being planned for
       that port held off the commit but left the planner busy. The port
       counted as planning from then on, so it was never acquired again, and
       no other port could be given a port-only step until the next PHC step
       (``rx_reset_edges`` on seed 205, port 3 still out 300 us after its
       last reset).
     - high
     - A reset of the plan's port drops the plan and frees the planner in the
       same cycle. Assertions bound the planner's busy time and the markers a
       ready port can go without an acquisition or a step.
     - port time unit test (a port reset that reaches the core in the
       plan's commit cycle), top tests ``rx_reset_edges`` and
       ``rx_reset_edges_205``
   * - 43
     - Port time state moved into a register file has no reset. After
       power-up or a core reset alone the first marker is compared with a
       stale mirror (say 317 s), the port-only step moves the port 317 s
       from the PHC, and the port locks there with every stamp wrong.
       Settings in a register file would lose their reset values.
     - high
     - Each port keeps a state-valid flip-flop, cleared by the core reset
       and by its own reset. A first marker reads no row, starts from zero
       and writes the whole base row and a cleared loop row. Settings stay
       in flip-flops.
     - top test ``core_reset_state`` (rows overwritten at random, zero
       integrator at every first loop stage, stamps within 1.5 ns), port
       time unit test (rows overwritten at port and core resets), register
       model reset-value check
   * - 44
     - A completion read samples the head row in the cycle the merger
       writes it. The read data is undefined, but the level already counts
       the entry, so the read arms, word 0 is garbage and the later words
       show the real entry.
     - high
     - The level counts an entry only from the cycle after its row is
       written, so such a read finds the FIFO empty and does not arm. The
       popping read of the last word reads no row, so a push into a full
       FIFO can take the freed row in that cycle.
     - regs unit test (a push in every cycle of four-word reads from empty,
       half-full and full FIFOs, every capture read once and whole), top
       tests ``ts_read_race`` and ``ts_read_race_macro``
   * - 45
     - The register-file moves do not reach the limit. Recomputed on the
       parts table, the merger without its FIFO storage is still about
       19,700 cells and the registers about 5,000, and the design lands
       near 47,000.
     - high
     - One reader per port for both streams with the pre-merge in it, and a
       record held once on the way to the log. The limit stands and the
       miss is listed with its best figure.
     - ``make synth`` (cells, flip-flops and total area with macros against
       release 1.0)
   * - 46
     - Histogram banks are never cleared at reset. After power-up the active
       bank holds undefined counts and samples are added on top.
     - high
     - Both banks are cleared after a core reset (129 core cycles). Samples
       taken meanwhile are counted as not binned, swaps are refused and
       reads return zero until the clear ends.
     - histogram unit test ``reset``, top test ``hist_resets`` (both banks
       read zero after a core reset under load)
   * - 47
     - The RX stamp arrives with the last beat, too late for an order sent
       before its trigger frame has ended, so the fastest orders are
       missing from the histogram.
     - high
     - In the extended build the RX sideband carries the SOF stamp with
       ``sof_valid`` from the frame's second beat on.
     - RX stamp unit tests ``extended`` and ``extended_reset``, top test
       ``hist_early``
   * - 48
     - One register-file write port a cycle meets two TX events (a decision
       in the next SOF's cycle) and an RX event at once.
     - medium
     - Each stream's register file has its own write port, so the RX event
       is written at once. A one-entry TX hold takes the second TX event,
       and a held event is still written during a port reset.
     - merger unit tests (a decision in the SOF cycle with an RX event in
       the same cycle at full load, all three logged once and in order),
       event writer unit test ``decision_sof_rx`` (write order)
   * - 49
     - Four ports at line rate give a histogram sample every 2.42 core
       cycles, not every six, and the four can arrive together.
     - medium
     - One sample per core cycle taken in turn, four samples held per port
       crossing, and the rows just written forwarded to the next update.
     - histogram unit tests ``raw`` (read-after-write distances 1 to 4 on
       one row) and ``back_to_back`` (one port's samples in consecutive
       cycles under swaps), top tests ``hist_line_rate`` and
       ``hist_same_bin``
   * - 50
     - The histogram statistics in flip-flops are about 1,250 bits, near the
       unit's whole share, and unbanked they cannot match a frozen bank's
       bins.
     - medium
     - The statistics are rows of the banked register files, updated in the
       same read, add and write as the bins.
     - histogram unit tests ``swap_load`` and ``saturate``, top test
       ``hist_swaps`` (each frozen bank's count and sum equal to its bins
       and to the model)
   * - 51
     - A trigger without seconds aliases. One 0.5 to 1 s old reads as later
       than its SOF, and one just over 1 s old as a tiny latency.
     - low
     - The trigger carries the two low bits of the seconds, and the
       difference is taken modulo four seconds.
     - TX latency unit tests, top test ``hist_causes``
   * - 52
     - The servo clamp and a slew at its ceiling could take the PHC rate
       offset past the port trim's 1,526 ppm, so a register setting could
       unlock every port.
     - high
     - ``SERVO_CLAMP`` saturates at 900 ppm and ``SLEW_RATE`` at 500 ppm.
     - regs unit test, top tests ``trim_edge_up`` and ``trim_edge_down``
   * - 53
     - ``FREQ_ADJ`` and the addend base were not bounded. ``FREQ_ADJ`` at
       0x7FFFFFFF or ``ADDEND_INT`` at 3 takes the PHC rate far past the
       trim, and the base's offset is not fed forward to the ports.
     - high
     - ``FREQ_ADJ`` saturates at 900 ppm either way, and the addend base at
       nominal plus or minus 10 ppm, so the PHC stays within about
       1,410 ppm of nominal at any register setting.
     - regs unit test (writes at and past both bounds), top tests
       ``freq_edge_up``, ``freq_edge_down`` and ``freq_edge_minimal``
   * - 54
     - A 900 ppm ``FREQ_ADJ`` step in one write moves stamps past 1.5 ns
       (1.8 ns) for a few microseconds, and a slew at its ceiling started
       within about 20 us of it leaves a port 100 ppm on the far side
       unlocked at the slew's end.
     - medium
     - None in this release. The ports feed the new rate forward only at
       their next marker, so a large rate step in one write shows as a
       transient error. Applying a new word through a bounded ramp in the
       rate unit would remove it.
     - top test ``freq_step_slew`` (a listed known failure)
   * - 55
     - A port's TX SOF is in its FIFO or head when the port is disabled,
       and another port holds a record 1 ns later that only this port held
       back. Closing stopped the port's frontier from gating at once, and
       the register-file read brought the SOF to the release matrix two or
       more cycles later, after the other port's record had left. The SOF
       was dropped below the last released record and counted in a gap
       record (``merger.seed1`` in Verilator).
     - high
     - A closing port keeps holding release back with the frontier of its
       undrained streams until each stream's head and FIFO are first seen
       empty together, and the undrained streams are merged by key.
     - merger unit test ``drain_race`` (closes on an RX watermark's write
       and on a just-visible TX entry, both builds), ``merger.seed1`` in
       Verilator
   * - 56
     - A restart of a port's time logic cleared local time at once while
       the event writer ran. In ``stop_step`` port 1's clock stops with a
       step outstanding and the core restarts its time logic with the clock
       stopped. At the first edge after the clock runs again the RX frontier
       was epoch 0, second 1023 and the TX frontier epoch 0, 60 ns, both
       offered to the running writer as watermarks (row 41's hazard).
     - medium
     - The port half makes the event writer's reset from the port and core
       resets and the restart, and local time is cleared on it, so a
       restart stops the writer at the edge that clears local time. Events
       the stamp units give meanwhile are counted as lost.
     - port time unit test (local time never cleared with the writer
       running), the TX and RX stamp units' frontier assertions, top tests
       ``stop_step`` and ``stop_restart``
   * - 57
     - ``FREQ_ADJ`` goes from 0 to -900 ppm in one write with the addend
       base at its bound and ports 100 ppm either side. The PHC took the
       new rate at once, but each port took its new trim only at its next
       marker, so it ran up to two marker periods at the old rate and fell
       1.2 ns behind. Its trim then sat at its limit, and a slew at its
       ceiling started soon after left the far port 1.8 ns off when it
       ended. A servo update across its whole clamp (1,800 ppm) does the
       same through the same load.
     - high
     - The PHC reaches a new word in 32 ppm steps 79 cycles apart, and the
       rate the ports are given leads the ramp by about 1.5 marker periods.
       A slew's extra is given to the ports 256 cycles before the PHC takes
       it and taken away from them as far ahead of its end.
     - PHC unit test (every ramp step, the lead and the slew's start and
       end), top tests ``freq_step_slew``, ``freq_edge_up``,
       ``freq_edge_down``, ``trim_edge_up``, ``trim_edge_down``
   * - 58
     - The servo accepts a sample that asks for a step with no step
       pending, and the host writes ``STEP_SEC_HI`` two to seven cycles
       later. The host's step reaches the PHC first and the servo's request
       is refused, as the specification allows, but the servo's own
       assertion required that no step be pending at its request, and
       fired.
     - low
     - The assertion now requires that the PHC refuse a servo request that
       meets a pending step. The servo takes its next sample normally.
     - top tests ``probe_step_meet`` and ``probe_step_meet_minimal``
   * - 59
     - Port 2 carries light traffic and is disabled. It takes a decision
       6.7 ns after the ``PORT_CTRL`` write, before it can see the new
       enable, so the event is stamped under the old one. The merger had
       closed the port at once and seen both of its streams empty, so the
       port stopped holding release back and wrote its exclusion record.
       The entry reached the FIFO a few cycles later, below a record
       another port had released meanwhile, and was counted as lost
       although the specification has the merger drain it.
     - medium
     - A port closed for a lost acquisition or a disable keeps both streams
       undrained for the first 32 cycles of its drain, even while they are
       empty. A timed-out or reset port stamps nothing more and drains as
       before.
     - top test ``probe_enable_burst`` (24 disables timed 1 to 9 ns before
       a decision)
   * - 60
     - A port's reset falls and rises while its clock is stopped. The reset
       synchronizer clears its flops asynchronously and releases two edges
       after the clock runs again, as intended, but its release check saw
       the input high at every edge and required the output high at once.
     - low
     - The check counts the input's falling edges and starts its window
       again after one.
     - top test ``probe_restart`` (a reset pulse inside a clock stop on
       three ports under load)
   * - 61
     - A port is reset with the PHC in epoch 8, its RX stream carrying
       watermarks only. The reader took the restart's time (epoch 0, second
       0) as the stream's next possible time and compared every later
       watermark with it, eight epochs apart, so each was judged below it
       and never used. The stale time stayed the frontier of the included
       port, and release either stopped for good or passed records above
       the port's real frontier. The same held in epoch 0 at low seconds of
       513 or more.
     - high
     - A restart, or a closed port that is not acquired, clears the
       stream's base. Without a base every live entry is used whatever it
       compares as, and the base is set again by the first live entry used
       while the port is acquired (after a restart, once the stream's FIFO
       has been seen empty). The pre-merge includes a port only on both
       bases, and an event that arrives meanwhile waits in its FIFO.
     - merger test ``far_reset`` (epoch 8, and epoch 0 at second 597), top
       tests ``reset_watermarks``, ``reset_watermarks_597`` and
       ``reset_watermarks_597_minimal``
   * - 62
     - Port 1's clock stops for 2.2 us and the core drops its lock and
       times it out. The lock flag crossed into the port clock through a
       plain two-flop synchronizer, which held the lock while the clock was
       stopped. An RX frame whose SOF came at the second edge after the
       clock ran again was given a sideband marked locked, 2,241 ns behind
       the line time. TX events and latency samples took the same flag.
     - high
     - The lock flag goes through a reset synchronizer whose clears the
       core's lock drives, so it falls at once, also on a stopped clock,
       and rises through the two flops.
     - port time unit test ``lock_stop`` (stops of 2.2 us and 40 ns), top
       test ``lock_restart``
   * - 63
     - Addend base at +10 ppm, ``FREQ_ADJ`` at +900 ppm, every port at
       -100 ppm, and slews of 10 to 29 ns at 500 ppm, each replaced by one
       of the opposite sign. A replaced slew stopped its extra in the PHC at
       once, while the ports kept it for one to two marker periods. After a
       reversal upwards a port trailed by up to 0.5 ns with 16 ppm of trim
       left to recover, and stamps marked locked reached 1.75 ns.
     - high
     - A write during a slew's lead or run takes the extra from the ports'
       rate at once and lets the PHC keep it for as many cycles as the ports
       had it ahead, 256 in the run. The new slew starts beside it (row
       70).
     - PHC unit test (reversals in the run and in the lead, a zero offset
       in the run), top tests ``slew_reversals_up``,
       ``slew_reversals_down`` and ``slew_reversals_minimal``
   * - 64
     - In the case of row 63, while a port caught up with its trim clamped,
       its integral kept growing, and the drop of the rate at the next
       reversal found it wound up by up to 100 ppm, so the port ran ahead
       by over 1 ns.
     - high
     - The integral is bounded so that the feed-forward less the integral
       stays within the trim's range.
     - port time unit test ``port_time.windup``
   * - 65
     - A time write just below second 2^48, then the seconds wrap. The
       PHC's own checks of its advance and of monotonic time took the time
       as a plain number and failed in the cycle of the wrap.
     - low
     - Both checks count time modulo the 48-bit seconds' span.
     - PHC unit test (time written 10 us below the wrap), top test
       ``sec_wrap``
   * - 66
     - The log drains and goes idle, one port is disabled, and the PHC makes
       two steps with no traffic. When the port is included again, its
       inclusion record takes the last released key, now two epochs behind
       the PHC. The output found that key in neither the current nor the
       previous epoch, dropped the record as stale and counted it as a lost
       event, so the log showed one loss and no inclusion.
     - high
     - Only events are dropped as stale or counted as lost. An inclusion
       record, and an exclusion record below the last released key, are
       written at the epoch and time of the last record written, whose 48
       bits of seconds the output already keeps, so no extension is needed
       for them.
     - merger test ``idle_two_steps``, top test ``idle_inclusion``
   * - 67
     - On a port at the largest latencies, RX event frames back to back fill
       the RX FIFO while the TX stream is idle. In a cycle with an RX loss
       entry and a TX watermark both ready and nothing above them, the
       writer's stream select took TX while its entry multiplexer took the
       RX loss entry, so the RX loss count went into the TX FIFO.
     - medium
     - The TX watermark also waits for a ready RX loss entry, as the write
       order requires, and the stream select follows the RX stream's own
       writes, so the select and the entry always name the same stream.
     - event writer test ``rx_loss_tx_mark``, top test
       ``writer_rx_loss``
   * - 68
     - The last released key was refreshed only when a record was released.
       After an idle log across eight or more steps, or an idle log of
       between one and two seconds within an epoch, live events compared as
       below that key on the narrowed key and were dropped and counted.
     - high
     - The output drops its last key once the PHC has passed a second
       boundary or a step since the release and 512 core cycles have gone
       by. No record below the key can arrive by then, and until then the
       comparison is exact. An inclusion then takes its port's own frontier.
     - merger tests ``idle_nine_steps``, ``idle_gap_early_1200ms`` and
       ``idle_gap_1700ms``
   * - 69
     - At full load a decision comes in a SOF cycle with an RX event beside
       it, and decisions of earlier frames, whose delays differ, follow in
       each of the next three cycles. The RX event, in its third cycle of
       waiting, went ahead of TX while the hold was full, so the decision of
       that cycle was dropped and counted with the TX FIFO a third full.
     - medium
     - The RX stream now has a write port of its own, so no RX event waits
       in the writer and none can push a TX event out.
     - event writer test ``decision_run_rx``, top test ``lock_restart`` in
       Verilator
   * - 70
     - Core clock 360 MHz, no ``FREQ_ADJ``, ``SLEW_RATE`` 500. A +40 ns slew
       runs, and ``SLEW_OFFSET`` is written with -40. The write waited until
       the PHC had ended the old slew, so the new extra reached time 598
       core cycles after the write, against the 356 given for every write.
     - medium
     - Every write starts its slew at once. The PHC ends the old slew with
       its own copy of the extra and an 8-bit count, while the new extra is
       computed and led. Only one slew was ended at a time, and a write in
       the next slew's lead while one was being ended dropped that slew.
       Row 76 replaced that rule with the delay line.
     - PHC unit test, top tests ``slew_replace_run``,
       ``slew_replace_run_minimal``, ``slew_replace_lead`` and
       ``slew_replace_nested``
   * - 71
     - A TX frame of 41 bytes matches the IPv4 and UDP fields, and the null
       lanes of its last beat hold the nibbles 0 and 2 where bytes 42 and 43
       would be. The one-step engine took them as a Sync's messageType and
       versionPTP and cleared byte 40, a byte of the frame.
     - low
     - A decision within a beat checks tkeep of the lanes it reads. The
       match flags are only used in later beats, which are full.
     - one-step unit test ``short_ends``, top tests ``onestep_short`` and
       ``onestep_short_extended``
   * - 72
     - A slew is ended while the next one is computed and led. The next
       slew is ended from its lead by a write in the first cycle after the
       first ending stops. The remainder had not yet taken the next slew's
       offset, so the ending started from the first slew's leftover and
       took 0.5 ns in one cycle.
     - high
     - The remainder takes the offset in an ending's last cycle too, so it
       holds the next slew's offset from the first cycle in which the PHC is
       free.
     - PHC unit test (a write swept across the end of an ending)
   * - 73
     - During a ramp a slew job waits for the rate unit. A second
       ``SLEW_OFFSET`` write, with another ``SLEW_RATE``, came in the cycle
       in which that job started, and the job ran with the first write's
       rate. The ports were given that extra until the second job ended.
     - medium
     - A slew write holds a slew job back for one cycle, so the job takes
       the new rate.
     - PHC unit test (a restart swept across a ramp step and across the
       cycle the extra is ready)
   * - 74
     - A slew write is followed by a write of zero and then a ``FREQ_ADJ``
       write. The frequency load restarted the cancelled slew's job, so a
       ramp step came one computation late, and the rate unit stayed busy
       after a one-step ramp.
     - low
     - A write of zero cancels the slew job, whether it runs or waits.
     - PHC unit test
   * - 75
     - The minimal build, which has no RX stream, is laid out whole. The
       clock gates of each merger reader's RX next-time and RX payload
       registers never open, and synthesis keeps the 308 registers with an
       undriven clock: untimed logic in the layout.
     - low
     - The reader builds those registers only when the build has an RX
       stream. The layout check now counts unconstrained endpoints and fails
       on any.
     - ``make pnr`` (minimal ``elt_tsu``: 0 unconstrained endpoints)
   * - 76
     - Addend base at +10 ppm, ``FREQ_ADJ`` at +900 ppm, ``SLEW_RATE`` 500,
       every port 100 ppm slow with TX traffic. ``SLEW_OFFSET`` +300, then
       60 rounds of -300, +300 195 to 250 cycles later, and 360 to 600 idle
       cycles. The second write of a round came while the replaced +300
       slew was still being ended and the ports had the -300 extra, so that
       slew was dropped. The ports kept up to 175 cycles of its extra and
       time never took it. Every port lost lock, and stamps marked locked
       were 1.56 ns off.
     - high
     - Time takes exactly the ports' sequence of extras 256 cycles later. A
       free-running 8-bit counter stamps the cycle in which the ports get a
       segment and the write that ends it. A segment ended in its lead
       waits in a three-entry queue, and the PHC starts and stops each
       segment when the counter comes round to its stamps.
     - top tests ``slew_train_up``, ``slew_train_down``,
       ``slew_train_minimal``, ``slew_train_extended``, PHC unit test
   * - 77
     - A second write made exactly 256 cycles after the ports got the first
       extra. With 8-bit stamps a segment of 0 cycles and one of 256 look
       alike, so the plan could queue the segment and stop it at once, or
       start it open and load the remainder from the offset the write
       replaces. The same alias appeared at the cycle in which the ports
       get an extra.
     - high
     - A write in the cycle in which the PHC takes the open segment gives it
       its stop stamp, and the PHC runs it closed for the 255 cycles the
       ports had it. A write in the last cycle before the ports have an
       extra restarts the computation, so no segment is shorter than one
       cycle. A queued segment is asserted to last 1 to 254 cycles.
     - PHC unit test (writes swept across both boundaries)
   * - 78
     - ``SLEW_OFFSET`` +1 ns at 500 ppm runs to its end, and +300 ns is
       written 10 cycles after the ports lose the first extra. The end test
       read the first slew's remainder while the second was in its lead, so
       the ports would lose the new extra in its first cycle and time would
       then take 300 ns that the ports never had.
     - high
     - The end test is made only while time runs the ports' own open
       segment, and the remainder is loaded whenever no open segment in
       time uses it.
     - PHC unit test (second write swept over the first slew's last
       cycles)
   * - 79
     - ``FREQ_ADJ`` written, then ``SLEW_OFFSET`` two cycles later. The slew
       job waits for the frequency job, and time took the extra about 416
       cycles after the write, against the 356 stated for every write. A
       frequency write during the slew's computation restarts it again.
       ``SLEW_OFFSET`` written every 60 cycles during a ramp holds the
       ramp's next step back.
     - medium
     - The specification gives 356 cycles for a write that finds the rate
       unit idle, 435 for one that finds a frequency job under way, and the
       order between slew and frequency jobs in its requests that meet. The
       longer bound and the ramp held back by slew restarts are listed in
       the README's known issues.
     - PHC unit test (a write in the first cycle after reset, writes during
       ramp steps)
   * - 80
     - The specification gave neither the cycle a ``SLEW_OFFSET`` write
       counts from, nor the least delay before the ports get the extra,
       nor the outcome of a write in the cycle the ports would get it, nor
       when the slew active bit rises, so a test could not place a write on
       those boundaries.
     - medium
     - The specification gives the write's cycle, the 85 cycles, the
       boundary outcomes and the rise of the slew active bit.
     - PHC unit test
   * - 81
     - A 500 ppm slew runs with the base at +10 ppm, and the base is then
       written at -10 ppm. The specification did not say whether the extra
       follows the base. The PHC's ceiling assertion compared the running
       extra with the new base and failed in every cycle.
     - low
     - The extra is fixed at its computation, truncated, and a later base
       write leaves it. The ceiling is asserted on each new extra against
       the base it was computed from.
     - PHC unit test (base written under a running slew)
   * - 82
     - The specification's end rule for an extra of 2^24 or more cannot be
       reached, because the base bound keeps every extra below 2^23.
     - low
     - The clause is gone. The PHC asserts that a queued extra fits 24 bits.
     - PHC unit test
   * - 83
     - With a three-entry queue the specification's "about 80 cycles" and
       "up to four" slews ended in one lead were wrong, and three entries
       suffice only if a queued segment reaches time within 257 cycles of
       its start.
     - low
     - The ports get a new extra at least 85 cycles after its write, and a
       write before that restarts the computation, so segments start at
       least 85 cycles apart. The PHC takes a queued segment 255 cycles after its start
       stamp, and time advances by it 256 cycles after the ports. The
       specification says 85 and three, and the PHC asserts that the queue
       never overflows.
     - PHC unit test (three slews ended within one lead, the third write
       swept)
   * - 84
     - A core reset while the ports have an extra. The plan's check that
       time follows the ports would compare against extras from before the
       reset, and its counter was not listed among the reset registers.
     - low
     - The counter is reset, and the check waits 256 cycles after a reset.
     - PHC unit test (core reset with ended segments pending)
   * - 85
     - Base at +10 ppm, ports 100 ppm slow, a +500 ppm slew running and
       ``FREQ_ADJ`` ramping from 0 to 900 ppm. In the last three ramp steps
       the ports are given the word, the ramp's lead and the slew, and they
       need more than their trim for under a microsecond.
     - low
     - The specification states the exception with its figures (Lock), and
       the README lists it among the known issues.
     - none
   * - 86
     - ``SLEW_OFFSET`` written, and a frequency load (a servo update, or
       ``FREQ_ADJ`` or the base in the unit) one cycle later. The slew job
       started in the cycle of the load, before its request was registered,
       so the abort missed it. The new word's first step came 158 cycles
       after the load, and the extra took the new base without the restart.
     - low
     - The rate unit starts no job in the cycle of a frequency load.
     - PHC unit test (a frequency or base load 1 to 100 cycles after a slew
       write)
