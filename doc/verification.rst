Eltanin-TSU verification
========================

The tests of ``make test`` run in the simulator, which counts no line or
branch coverage. We therefore run the same benches in Verilator for coverage,
read the test plan's cover points from Verilator's coverage database, and
prove the properties that random tests reach least easily with SymbiYosys.
Every property of a proof is also bound into the simulation benches as a
concurrent assertion, so the tests check it on every run.

Coverage
--------

``make coverage`` builds each testbench once per build in Verilator with
``--coverage-line --coverage-user`` (``build/cover/obj/<unit>.<build>``), runs
every unit test of ``make test`` and the top-level tests listed in
``dv/top/cover_tests.txt`` on their own seeds and plusargs with a random start
state, and merges the coverage of all runs. The top-level model is compiled
without optimization, because an optimized one takes over half an hour to
compile, and the unit benches are compiled with optimization. It is built
with ``ELT_TB_COVERAGE``, which leaves out the random slew, slew probe and
slew timing tests, none of which is in the list, because each test process
is compiled as one function and with them the largest needed over 6 GB. Two
top-level models compile at a time at most. At that speed
a top-level test runs several times slower than in the simulator, and the
servo tests at the 100 us reference period, which simulate milliseconds,
take ten minutes or more. They stay out of the list. The servo's states and
transitions are reached instead by ``top.servo_moves``, which runs the servo
at a 10 us reference period, the shortest the reference input takes, with
the gains scaled for it. It locks, is disabled in acquire, in locked and in
holdover, steps when the reference phase moves by 80 ns while locked, and
goes to holdover and back when the reference stops and returns, all in
about 0.56 ms of simulated time. The pulse monitor checks every state and
frequency word against the servo model on the way. In the coverage model it
took 105 s of CPU time (``make build/cover/top.servo_moves.result``) and in
the simulator 17 s. Because it runs beside the other tests on eight jobs, we
expect it to add well under a minute to the coverage run. ``make coverage`` then prints:

- line and branch coverage of the files under ``rtl/``, each against 90%;
- every cover point of ``dv/top/cover_points.txt``, hit or missed.

It fails when a figure is under 90% or a cover point is missed, unless
``dv/known_failures.txt`` has a line for that shortfall (``coverage.line``,
``coverage.branch`` or ``cover.<point>``) with its reason. It also fails when
a test of the run fails and is not listed there as a known failure, because
the coverage of a failed run proves nothing. ``make coverage-report`` prints
the same summary for the results already in ``build/cover`` without running
anything. Lines that no test
can reach are listed in ``dv/coverage_exclusions.txt`` as ``FILE:FIRST-LAST``
with the reason beside each range.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/top/tb_cover.sv``, an observer that
the top-level bench instantiates once. It sees only the ports of ``elt_tsu``
and the bench's own models, never a signal inside the design. The log is
rebuilt from the AXI traffic: beats inside the ring are kept in a byte image,
and each producer pointer written back to ``WB_ADDR`` releases the records
below it for decoding. Ring base, size and write-back address are taken from
the APB writes that set them. Verilator's ``get_coverage()`` returns 0, so the
bins are read from the merged database by their names.

=================  ===========================================================
Covergroup         Bins
=================  ===========================================================
``cg_record``      each record kind in each size it can take (TX SOF, commit,
                   abort and RX PTP in 8 and 16 bytes, gap, exclusion and
                   inclusion in 16 bytes)
``cg_membership``  exclusion for marker timeout, port reset and loss of
                   acquisition, inclusion on acquisition
``cg_loss``        a lost event of each port's TX and RX stream, from the
                   scoreboard's unmatched events of a test that logged a gap
``cg_corner``      a stamp taken before a second boundary (and before a
                   1,024 s wrap) whose record left after the PHC passed it,
                   records of the old epoch leaving more than 2 us after a
                   negative step was requested and before the first record of
                   the new epoch, a timeout exclusion preceded by records of
                   that port written after its clock stopped, a one-step Sync
                   whose correctionField beats (2 and 3 over Ethernet, 6 and
                   7 over UDP) were stalled by the MAC, and a commit and an
                   abort in the SOF cycle of the next frame
``cg_servo_*``     each servo state and each transition of the
                   specification, as seen in successive ``SERVO_STATE`` reads
``cg_dma``         SLVERR and DECERR on a data burst and on the pointer
                   write-back, a burst split at a 4 KB boundary inside the
                   ring and a burst that wraps from the ring end to its base
=================  ===========================================================

Runs in Verilator
-----------------

``make vtest`` runs every test of ``make test`` in Verilator, on the same
seeds and plusargs and from a random start state. The unit benches are
compiled with optimization and the top-level benches without, like the
coverage models but without coverage. An optimized top-level model took over
an hour to compile on the shared machine and had not finished when we
stopped it, while the unoptimized one takes about five minutes of CPU time.
With ``VTEST_UNOPTIMIZED=1`` the unit models are built without optimization
as well. Each run has a limit of one hour of wall-clock time
(``VTEST_TIMEOUT``), because the servo tests at the 100 us reference take up
to 17 minutes of CPU time in an unoptimized model and a shared machine can
stretch that several times. A single test runs with its own result file, for
example::

   make -j3 build/vtest/top.accuracy.result

The model is rebuilt on every call, so a second test in the same model is
run with ``-o build/vtest/obj/top.default/built``. Results go to
``build/vtest``.

Every unit test and every top-level test of ``dv/top/cover_tests.txt`` runs in
Verilator under ``make coverage``. ``port_time.default`` takes 204 s in the
optimized coverage model (``make build/cover/port_time.default.result``) and
814 s of CPU time in an unoptimized model.

The two simulators draw different random streams from the same seed, so a
bench must hold for every stream, not for the one its seed gives in one
simulator. ``ref_io.period`` scales the servo's lock threshold with its
64 us period, because with the threshold of the 100 us example the servo
can report lock after 9 samples while the loop is still settling, and the
hold after lock then reaches 5.2 ns against the test's 4 ns. With the
scaled threshold seeds 1 to 30 in Verilator and 101 to 106 in the simulator
hold under 2 ns. ``rx_stamp.time_cleared`` resets the unit a few cycles
after every time it sets local time, so that a frame that begins in the
last cycle before local time is set again, with its PTP event still
pending, comes up in every run. Local time is cleared on the event writer's
own reset edge, and the bench expects the RX frontier to follow it.
``top.rx_reset_edges`` resets port 3 14 times, also against the commit of a
port-only step plan for that port, and checks that the port is acquired
again within 300 us. It passes in Verilator on its own seed and in the
simulator on seeds 48 and 205 (``top.rx_reset_edges_205``).

Results in Verilator
~~~~~~~~~~~~~~~~~~~~

The runs below were taken with ``make vtest`` on the RTL of commit 1f1059b
and its benches. The machine was shared
with the CI run for most of the time, with a load between 8 and 45 on
eight cores, so wall-clock times are up to three times the CPU times that
Verilator reports.

All 55 unit tests pass in the optimized models. ``phc_text.timing``, added
later, and ``phc`` with the PHC bench's later checks were run on their own
in the same way (``make build/vtest/phc_text.timing.result``) and pass.

All 117 top-level tests pass in the unoptimized models: 82 in the default
build, 20 in the minimal build, 12 in the extended build and 3 in the
default build on the register files' macro models. No test is left out.
The servo tests at the 100 us reference are the longest, up to 1,894 s of
wall-clock time (``servo_host``, 1,054 s of CPU time), which is why
``make vtest`` has its own one-hour limit. ``top.reset_random`` took 307 s
and ``top.sync_core_reset`` 613 s, inside the 20-minute limit of ``make
test`` as well.

==============================  ========  ======  ========  =======
Test                            Build     Result  Wall (s)  CPU (s)
==============================  ========  ======  ========  =======
``main``                        default   pass         149       49
``main_minimal``                minimal   pass         132       46
``main_macro``                  macro     pass         176       61
``audit``                       default   pass         301      101
``accuracy``                    default   pass         262       88
``rollover``                    default   pass         122       42
``neg_step``                    default   pass         129       44
``clock_stop``                  default   pass         187       64
``resets``                      default   pass         540      183
``axi_error``                   default   pass         135       45
``regs``                        default   pass         192       66
``regs_minimal``                minimal   pass         172       58
``overload``                    default   pass         104       35
``ring_full``                   default   pass         164       55
``servo_lock``                  default   pass        1566      704
``servo_lock_phase``            default   pass        1514      657
``servo_step``                  default   pass        1038      383
``servo_host``                  default   pass        1894     1054
``servo_holdover``              default   pass        1759      959
``servo_return``                default   pass        1414      623
``servo_glitch``                default   pass        1598      829
``servo_period``                default   pass        1396      801
``ref_output``                  default   pass         587      396
``servo_core_reset``            default   pass         662      650
``servo_fast``                  default   pass          91       90
``servo_moves``                 default   pass          90       89
``servo_minimal``               minimal   pass           8        8
``trim_edge_up``                default   pass          99       97
``trim_edge_down``              default   pass          98       98
``freq_edge_up``                default   pass          98       98
``freq_edge_down``              default   pass         101      100
``freq_edge_minimal``           minimal   pass          92       91
``freq_step_slew``              default   pass          81       80
``timeout_300``                 default   pass          60       60
``timeout_2000``                default   pass          58       57
``envelope_edge``               default   pass          45       43
``past_edge``                   default   pass          45       44
``join_leave``                  default   pass          71       69
``step_reacq``                  default   pass         132      126
``stop_queued``                 default   pass          94       89
``core_reset_incl``             default   pass          66       63
``neg_step_full``               default   pass          50       49
``onestep``                     default   pass          56       52
``onestep_minimal``             minimal   pass          49       46
``onestep_stall``               default   pass          44       41
``onestep_rollover``            default   pass          63       59
``onestep_disable``             default   pass          53       50
``rx_stamps``                   default   pass          76       72
``rx_short``                    default   pass          44       43
``audit_rx``                    default   pass         111      107
``rx_flood``                    default   pass          66       64
``ptp_resets``                  default   pass         159      155
``ptp_core_reset``              default   pass          89       84
``stop_lossless``               default   pass          62       60
``stop_restart``                default   pass          53       52
``pause_short``                 default   pass         109      108
``pause_short_shift``           default   pass         111      110
``clock_bursty``                default   pass          72       72
``stop_step``                   default   pass          59       59
``sync_core_reset``             default   pass         613      599
``sync_port_reset``             default   pass          99       96
``rx_reset_edges``              default   pass          61       60
``rx_reset_edges_205``          default   pass          60       60
``ts_rate_ok``                  default   pass          45       44
``ts_rate_over``                default   pass          44       44
``ts_read_race``                default   pass          54       52
``ts_read_race_macro``          macro     pass          63       62
``regs_macro``                  macro     pass          83       82
``comp_rewrite``                default   pass          80       80
``enable_stopped``              default   pass          74       73
``enable_latency``              default   pass          37       36
``stop_lossless_minimal``       minimal   pass          53       52
``clock_bursty_minimal``        minimal   pass          61       60
``ts_rate_ok_minimal``          minimal   pass          38       37
``ts_read_race_minimal``        minimal   pass          44       44
``comp_rewrite_minimal``        minimal   pass          81       80
``enable_stopped_minimal``      minimal   pass          78       77
``wb_error``                    default   pass          37       37
``wb_error_minimal``            minimal   pass          34       33
``abort_epoch``                 default   pass          41       40
``abort_epoch_minimal``         minimal   pass          33       32
``reset_random``                default   pass         307      306
``reset_random_minimal``        minimal   pass         260      259
``core_reset_state``            default   pass          74       73
``main_extended``               extended  pass          51       50
``hist_line_rate``              extended  pass          49       49
``hist_swaps``                  extended  pass          60       60
``hist_edges``                  extended  pass         104      104
``hist_early``                  extended  pass          38       38
``hist_causes``                 extended  pass          68       68
``hist_same_bin``               extended  pass          62       61
``hist_host``                   extended  pass          51       51
``hist_resets``                 extended  pass         179      178
``hist_random``                 extended  pass          45       45
``hist_rapid``                  extended  pass          65       65
``hist_port_enable``            extended  pass          60       60
``probe_regs``                  default   pass          63       63
``probe_regs_minimal``          minimal   pass          55       55
``probe_step_meet``             default   pass          48       48
``probe_step_meet_minimal``     minimal   pass          42       42
``probe_ts_fifo``               default   pass          86       85
``probe_steps``                 default   pass         212      210
``probe_stop_deep``             default   pass          69       69
``probe_flood_reset``           default   pass         135      134
``probe_restart``               default   pass          60       60
``probe_enable_burst``          default   pass         161      160
``probe_ties_epoch``            default   pass          34       35
``probe_moderation``            default   pass         191      190
``probe_pps``                   default   pass          53       52
``probe_pps_minimal``           minimal   pass          46       45
``probe_servo_entry``           default   pass           9        9
``probe_ref_freerun``           default   pass          77       77
``probe_ref_freerun_minimal``   minimal   pass          31       31
``probe_status``                default   pass          87       87
``probe_dma_irq``               default   pass          87       87
``probe_enable_burst_minimal``  minimal   pass         148      147
``probe_enable_burst_early``    minimal   pass         160      159
==============================  ========  ======  ========  =======

The tests added after that run, and the PHC unit test whose bench changed
with them, were run the same way on the RTL of commit 4f2f656 (``make
build/vtest/NAME.result``), and ``top.lock_restart`` and
``merger_writer.decision_run_rx`` on the RTL of commit c1e43a0, which
changed the event writer. Of the other tests, only the unit tests and the
top-level tests of ``dv/top/cover_tests.txt`` ran in Verilator on the later
RTL, in ``make coverage``.

====================================  ========  ======  ========
Test                                  Build     Result  Wall (s)
====================================  ========  ======  ========
``top.reset_watermarks``              default   pass          62
``top.reset_watermarks_597``          default   pass          74
``top.reset_watermarks_597_minimal``  minimal   pass          61
``top.idle_inclusion``                default   pass          51
``top.writer_rx_loss``                default   pass          65
``top.lock_restart``                  default   pass          73
``top.slew_reversals_up``             default   pass         262
``top.slew_reversals_down``           default   pass         254
``top.slew_reversals_minimal``        minimal   pass          85
``top.sec_wrap``                      default   pass          27
``merger.far_reset``                  default   pass           2
``merger.idle_two_steps``             default   pass           1
``merger.idle_nine_steps``            default   pass           1
``merger.idle_gap_early_1200ms``      default   pass           1
``merger.idle_gap_1700ms``            default   pass           1
``merger_writer.rx_loss_tx_mark``     default   pass           0
``merger_writer.decision_run_rx``     default   pass           0
``port_time.lock_stop``               default   pass           5
``port_time.windup``                  default   pass          17
``phc``                               default   pass          98
====================================  ========  ======  ========

Both pass in the simulator as well.

The tests added with the mends of the slew replacement and of the one-step
engine's null bytes, and the PHC unit test and slew reversal tests whose
RTL changed with them, were run the same way on the RTL of commit 8069780,
which the later commits leave as it is:

======================================  ========  ======  ========
Test                                    Build     Result  Wall (s)
======================================  ========  ======  ========
``phc``                                 default   pass         154
``one_step.short_ends``                 default   pass           1
``top.slew_replace_run``                default   pass          10
``top.slew_replace_run_minimal``        minimal   pass           8
``top.slew_replace_lead``               default   pass           6
``top.slew_replace_nested``             default   pass           9
``top.slew_reversals_up``               default   pass         282
``top.slew_reversals_down``             default   pass         315
``top.slew_reversals_minimal``          minimal   pass         101
``top.slew_reversals_nested``           default   pass         291
``top.slew_reversals_nested_down``      default   pass         335
``top.onestep_short``                   default   pass          15
``top.onestep_short_extended``          extended  pass          16
======================================  ========  ======  ========

The tests added with the mend of the slew delay line, the tests whose
expectation changed with it, and the other slew tests were run the same way
on the RTL of commit 60e63ec, which the later commits leave as it is. The
last column is the worst stamp error that the test reports:

==================================  ========  ======  ========  ===========
Test                                Build     Result  Wall (s)  Stamp (ns)
==================================  ========  ======  ========  ===========
``phc``                             default   pass         181
``phc_text.timing``                 default   pass         158
``top.slew_train_up``               default   pass         132        0.991
``top.slew_train_down``             default   pass         130        0.846
``top.slew_train_minimal``          minimal   pass         118        0.903
``top.slew_train_extended``         extended  pass         140        1.042
``top.slew_random_up``              default   pass         586        1.300
``top.slew_random_down``            default   pass         549        1.028
``top.slew_random_minimal``         minimal   pass         466        1.396
``top.slew_replace_run``            default   pass          16
``top.slew_replace_run_minimal``    minimal   pass          17
``top.slew_replace_lead``           default   pass          11
``top.slew_replace_nested``         default   pass          16
``top.slew_reversals_up``           default   pass         378        0.833
``top.slew_reversals_down``         default   pass         400        0.802
``top.slew_reversals_minimal``      minimal   pass         141        0.803
``top.slew_reversals_nested``       default   pass         474        0.888
``top.slew_reversals_nested_down``  default   pass         397        0.799
``top.freq_step_slew``              default   pass          71        0.898
``top.main``                        default   pass          42        0.512
==================================  ========  ======  ========  ===========

All of them pass in the simulator as well (``make test``).

Bench constructs that Verilator runs differently
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three constructs of our benches ran differently in Verilator 5.052 and were
rewritten so that both simulators give the same result. New bench code should
avoid them:

- Two nonblocking writes to one variable in one time step from a process
  that waits (an initial block or a task). The language keeps the last, and
  Verilator keeps the first. The APB master wrote its idle values at the end
  of a transfer and the next setup phase in the same time step, so
  back-to-back transfers lost their setup phase. The completion reads of
  ``top.ts_rate_ok`` then found nothing (4 of 745 captures read). The master
  now writes a shadow of the request with blocking writes, and one ``always``
  block puts it on the bus.
- An event control (``@`` or ``wait``) on an expression that reads a task
  variable which a fork of the same task also uses. Verilator moves the
  variable into the fork's frame and builds the trigger before that frame
  exists, so ``port_time.default`` and ``port_time.alive`` stopped on a null
  pointer at time 0. The port time bench takes such an edge on a static copy
  of the variable, and a wait on one bit of a vector loops on a change of the
  whole vector.
- A reference to an enum item of a design module through the hierarchy (such
  as ``u_core.u_error.SeqStep``). Verilator's width pass stops with an
  internal error on it in some builds of the bench, depending on the
  options, so the port time bench compares the state's ``name()`` instead.

Slew train tests on the earlier PHC
-----------------------------------

The slew train tests (``dv/top/README.rst``) fail on the PHC that ended one
replaced slew at a time and pass on the PHC with its slew delay line. We ran
them with ``make test`` and the tests of commit e86445a, on the RTL of commit
08bc060 and on that of commit e86445a, whose RTL is that of commit 60e63ec.
The table gives the failed checks, the worst stamp error checked, the round
in which ``STATUS.PORT_UNLOCKED`` was first seen set and the worst distance
of time from the model at the end of a round.

===========================  ========  =======  ======  ======  ==========  ========  =========
Test                         Build     RTL      Result  Failed  Stamp (ns)  Unlocked  Time (ns)
===========================  ========  =======  ======  ======  ==========  ========  =========
``top.slew_train_up``        default   08bc060  fail     1,954       2.898  round 15     11.622
``top.slew_train_down``      default   08bc060  fail     2,059      -2.738  round 18    -12.042
``top.slew_train_minimal``   minimal   08bc060  fail     1,145       2.171  round 15     11.558
``top.slew_train_extended``  extended  08bc060  fail       143       1.650  round 13     11.245
``top.slew_train_up``        default   e86445a  pass         0       0.789     never     -0.010
``top.slew_train_down``      default   e86445a  pass         0       1.055     never      0.010
``top.slew_train_minimal``   minimal   e86445a  pass         0       0.923     never     -0.010
``top.slew_train_extended``  extended  e86445a  pass         0       0.762     never     -0.010
===========================  ========  =======  ======  ======  ==========  ========  =========

On the RTL of commit 08bc060 time leaves the model by about 0.19 ns a round,
and every port reads unlocked in 40 to 48 of the 60 rounds. In
``top.slew_train_up`` all four ports are still unlocked at the end of the
test.

Proofs
------

``make formal`` runs each proof under a 15-minute limit and prints one line
each. A proof passes only when the tool reports a proof or a completed
bounded check. A counterexample, a time-out, an undecided proof or a tool
error fails, unless ``dv/known_failures.txt`` lists ``formal.<proof>`` with its
reason. The harnesses in ``formal/`` give both clocks of a crossing freely, so
either can run, pause or tick in the same step as the other, and hold every
reset over several clock edges at the start. Inputs change only at an edge
of their own clock. The proofs read the design with ``read_slang`` and take
immediate assertions, so each property module has a ``FORMAL`` branch of
immediate assertions beside the concurrent assertions the simulator runs.

The single-clock harnesses share ``fv_clocked_inputs``, which holds the
reset for the first four steps and keeps every free input stable between
rising clock edges. The merger proofs take their property modules from the
same bind files as the merger bench. The register block is proved as the
top itself, with its free inputs as its own ports, and the APB rules and
the input assumptions bound into it. The FIFO proof uses the FIFO's bind file
too, which hands its property module the data width rather than the type. The
handshake harness places its property module by hand, because ``read_slang``
refuses a bind whose type parameter names the bound unit's own type parameter.

=========================  ========  =========================================
Proof                      Depth     What it shows
=========================  ========  =========================================
``async_fifo_prove``       full      register-file FIFO of two streams of
                           (PDR)     4 entries, 2-bit data, the register
                                     file as a memory: no entry taken while
                                     full, no head while empty, every entry
                                     read once and in order in its stream,
                                     level never below the unread entries,
                                     a write pointer published only the
                                     cycle after its row is written, and
                                     every synchronizer input flips at most
                                     one bit per change
``sync_handshake_prove``   full      each load taken by a free source gives
                           (PDR)     exactly one ``dst_update`` with its
                                     bundle, in order, and ``dst_data`` does
                                     not change without an update, with
                                     loads given only while the source is
                                     free, as the wrapper's port rule says
``regs_bmc``               16 steps  an access is refused exactly when its
                           (BMC)     address is unmapped or misaligned, a
                                     refused read returns 0, a refused access
                                     gives no command strobe and changes no
                                     setting, a STATUS bit stays set unless a
                                     W1C write cleared it, and with no
                                     hardware event the second of two STATUS
                                     reads is the first with the written
                                     ones cleared
``merger_release_prove``   full      release matrix with two port sources:
                           (PDR)     at most one release a cycle, every
                                     successor taken is held until it is
                                     released and leaves once with its own
                                     contents, a record of a holding source
                                     is never below an earlier release, no
                                     release above a frontier that has held
                                     for three cycles, a head that every
                                     frontier has passed leaves within 5
                                     cycles while every source holds and
                                     release is enabled, and a closing port
                                     holds release back for no more than
                                     its drain (3 cycles here) and 2 more
``merger_premerge_prove``  full      pre-merge of one port with TX and RX:
                           (PDR)     the successor slot holds an offered
                                     record, a stream head taken reaches the
                                     slot unchanged, nothing is offered below
                                     the last released key, a holding port
                                     has a frontier, a port offers nothing
                                     new as it starts to gate, while it
                                     holds its fresh successors are not
                                     below its frontier floor, it holds
                                     while it gates, starts to hold only as
                                     it starts to gate and holds for at most
                                     its drain after that, while it gates
                                     the last record it handed over is not
                                     above either stream's next time, and
                                     ties go to TX
``merger_premerge_bmc``    30 steps  the same, and a fresh successor of a
                           (BMC)     holding port is not below the last
                                     record the port handed over, also
                                     across an exclusion
=========================  ========  =========================================

The 16 steps of ``regs_bmc`` are 8 core cycles: two of reset, then a STATUS
read, a write and a second read, or any other three APB transfers. Each step
beyond that roughly doubles the solver time. The register map the properties check against is written out in
``dv/regs/regs_props.sv`` from the specification's tables.

Release matrix
~~~~~~~~~~~~~~

Two port sources are the fewest at which heads collide, so the release proof
runs ``elt_merger_release`` with ``Sources`` at 2. The harness draws every key
from four bits, the epoch parity above three bits of nanoseconds, and holds
the rest of the capture at zero, so the codes are ordered as the keys are and
the release compares them with its own ``key_before``. Epochs 0 and 1 are
adjacent, so a record of epoch 1 follows every record of epoch 0. The parts of
a record that the harness holds constant are folded before the proof
(``opt_dff -sat``), so those register bits start at zero. The key bits and all
control state start free.

The properties are in ``dv/merger/release_props.sv``. They see only the
release's ports and keep their own copy of each port head, taken from the
successor as it goes in, so a released record is compared with the record
that went in. A record counts as held when its source held release back in the
cycle it was first offered. A closing port merges the streams it has not yet
drained as an open port does, so what it hands over during the drain is held
to the order too. Records that reach it after the drain are not, and the
output drops and counts any that arrive below the last released record, as the
specification requires. Inclusion records and two-step captures are left out of the order,
because the output gives an inclusion the time of the last record and a
two-step capture never reaches the log.

The proof takes as given what the pre-merge promises about its successor slot
and frontier:

- an offered successor that is not taken holds still;
- a fresh successor of a gating source is not below that source's last taken
  record, nor below any frontier the source showed, since it began to gate,
  before the cycle the successor is first offered (the frontier of that cycle
  may already be past it);
- no successor is offered below the last record the output kept, which the
  pre-merge sees two cycles after its release;
- a holding source has a valid frontier, and a source offers no new
  successor in the cycle it begins to gate;
- every gating source holds, a source begins to hold only as it begins to
  gate, and a source that has stopped gating holds for at most the drain
  bound (``DrainCycles``, 256 in the merger and 3 in the proof).

The hold is a free input of the harness, bound only by these promises, so the
proof covers a port that closes with entries still in its streams.

The same module checks these promises as assertions (``a_promise_*``) in the
merger bench, where the real pre-merge drives them, so every simulation run
checks what the proof assumes. The pre-merge proof below shows the same
promises at the pre-merge's own ports, all but one of them in full, with the
drain at 3 cycles as here.

The progress bound of 5 cycles for two sources is tight, and the same proof
with a bound of 4 fails. Every other source may release its head and its
successor first, and three cycles cover the hold and the frontier and
eligibility registers. The merger bench checks ``2 * Sources + 1`` cycles,
9 for four ports, which no proof covers.

The drain bound is checked on its own. A head that the frontier of every
gating port has passed, with release enabled and no port starting or
stopping to gate, waits no more than ``DrainCycles + 2`` cycles for a release.
A closing port can hold it back for its whole drain, and its frontier then
takes two cycles to leave the eligibility bits. The bound is tight, and the
proof with ``DrainCycles + 1`` fails. Any release ends the wait, because a
closing port's own records may still go first.

Pre-merge
~~~~~~~~~

The pre-merge proof runs ``elt_merger_premerge`` for one port with both
streams, keys drawn as in the release proof, and its settle and drain counts
cut to 2 and 3 cycles. The properties are in ``dv/merger/premerge_props.sv``
and run in the merger bench as well. The harness stands in for the readers
and the release matrix:

- a stream's frontier stays valid once set and is valid under a head;
- a head holds until the pre-merge takes it, or until it is not live or the
  port is closed;
- a stream's next possible time (its head, or its frontier without one) does
  not fall while the port gates or in the cycle it starts to gate, nor after
  the close while the stream still drains, because a new port life starts
  only while the port is excluded (the harness reads the drain state from the
  pre-merge);
- the port head in the matrix is renewed when it pops or is empty, as the
  matrix does;
- the last released key never falls, and it is not below a record of this
  port released two or more cycles earlier.

A head from a stale epoch is an exception to the third rule. The reader takes
it, moves its frontier back to the stale time and then drops the head, so the
stream's next time falls for a while. The harness leaves out stale heads that
would do that. In the merger bench they occur, so the helper
``check_taken_below_next``, which needs that rule, is checked in the proof
only. The promises themselves are checked in both.

The promise that a fresh successor is not below the last record the port
handed over rests, across an exclusion and inclusion, on the last released
key, and PDR needs far longer for it than for the rest. A full run that
also checked the floor against the frontier of the offering cycle closed
every property in 24 minutes on a heavily loaded machine, too long for CI.
``merger_premerge_prove`` therefore leaves that promise and its helper
``check_taken_kept`` out (``FV_SKIP_ORDER``), and ``merger_premerge_bmc``
checks every property to 30 steps, which is 13 core cycles after the reset. Within one gating the
proof does show, through ``check_taken_below_next``, that the last record
handed over is never above either stream's next possible time, which is
where the next fresh successor comes from.

Properties in simulation
------------------------

The simulation benches start the design from a random state, which only a
reset clears, so each property module checks nothing until a clock edge has
seen its reset asserted.

=====================================  =======================================
Bind file                              Runs in
=====================================  =======================================
``dv/async_fifo/async_fifo_bind.sv``   the FIFO bench and the top-level bench
``dv/sync/sync_handshake_bind.sv``     the synchronizer bench and the
                                       top-level bench
``dv/regs/regs_bind.sv``               the register bench and the top-level
                                       bench
``dv/merger/merger_bind.sv``           the merger bench and the top-level
                                       bench
``dv/merger/release_bind.sv``          the merger bench
``dv/merger/premerge_bind.sv``         the merger bench
=====================================  =======================================

The merger properties check its ports only: within an epoch no record taken
by the log is below the previous one (8-byte records are placed by their
delta), and records plus ``lost_count`` never exceed the events offered to
the writers, so nothing is duplicated. That count stops at a core reset in
mid-traffic, because events offered around it may be counted as lost after
it. That nothing is lost is checked by the
benches' scoreboards, which know which events were still in flight at the end
of a test. Only the pre-merge and the release matrix inside the merger have
proofs. The merger's own ports carry 48-bit captures and eight streams even at the
smallest ``Cfg``, which is too large for the proof tools, so its port
properties run in simulation only.

Latency histograms
------------------

The histogram tests of the top-level bench run in the extended build. The
bench, its histogram model and what each test checks are described in
``dv/top/README.rst`` under "Latency histogram tests". The review findings on
the histograms are covered by these tests:

=============================================  ===============================
Finding                                        Test
=============================================  ===============================
banks never cleared after a core reset         ``hist_resets``
trigger too late for an order sent before      ``hist_early``
its trigger frame has ended
four ports at line rate, samples arriving      ``hist_line_rate``,
together                                       ``hist_same_bin``
statistics banked with the bins, swap under    ``hist_swaps``
load
trigger seconds aliasing                       ``hist_causes``
=============================================  ===============================
