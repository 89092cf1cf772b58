Known issues
============

This list holds every missing feature, failing test, missed target and known weakness of the current state, one line each with its reason. A failing test stays in the suite. It is marked as an expected failure that names its line here, so ``make test`` still runs it and reports it without failing.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K1
     - Line coverage below 90% in the last full run
     - The last full ``make coverage`` (eight cores, after ``make test`` of the whole suite) measured 89.7% of lines (598 of 667) and 98.1% of branches (759 of 774), with all 51 cover properties and every cover point hit. Of the 69 missed lines, 58 were in ``rtl/regs/ydm_regs_pkg.sv``, whose register read functions returned from inside their case arms. Verilator 5.052 never counts a case arm whose statement is a return, which a four-line function shows. The functions now assign the word and return it once. The register unit test alone then reaches 93 of the file's 107 lines, which would put the suite at about 96% of lines, but the whole suite has not been run again since.
   * - K4
     - ``make pnr`` and timing sign-off
     - The large build fails setup at the slow corner in ``make synth`` (K46, K47, K70) and has not been laid out. Layout has been run on the operating-point coordinator, the counters and the refresh engine alone, which pass every layout check (README). The other units of ``PNR_UNITS`` have not been laid out.
   * - K5
     - CI takes longer than half an hour on eight cores and is estimated to come close to 120 minutes on two
     - A clean-clone run of ``.ci/run`` on eight cores, with a few other builds on the machine, took 2,301 s: 249 s for ``make lint`` and 834 s for ``make elab`` (both beside the tests), 1,588 s for ``make test``, 13 s for ``make coverage``, 160 s for ``make formal`` and 540 s for ``make mutants`` (28 killed, 2 survived and waived). Most of ``make test`` is the C++ compile of the large top-level coverage build. The steps up to ``make formal`` used about 147 CPU minutes and the mutants at most about 70 more, so two cores would need about 110 minutes. No run on two cores has finished.
   * - K71
     - Gate-level check of a synthesized netlist
     - The release check that runs one top-level test on the synthesized netlist and starts it from X in Icarus, checking that every control output is known after reset, has not been built.

Failing tests
-------------

Each test below fails and stays in the suite as an expected failure of ``make test``. The case of each is kept with its command log under ``build/sim`` when the test runs.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K31
     - ``test_errors[large]``
     - Testbench limit. With seed 2 every piece of channel 3 falls in one 64-byte block range of bank 15, row 3, and at cycle 1,074 the reference model stops with "search limit reached, too many writes in flight to one block". The controller keeps issuing commands up to that point. The earlier hang of this test (no RD or WR after cycle 902) was a read-mode lock kept on a queue slot that a new, held read had taken, and it is fixed.
   * - K32
     - ``test_target_idle_latency``
     - Target missed. The idle read to a closed bank takes 26 cycles from the AR handshake to the first R beat in 29 of 30 samples, but 29 cycles in one, in which a REFPB of another bank below the postpone limit issues in the cycle of the AR handshake. That refresh was decided a cycle before the read could be seen, and the read's ACT then waits for tPBR2ACT. Refreshes that would issue after the handshake are held for the read. The target is RL + 14 = 26 cycles.
   * - K33
     - ``test_target_random``
     - Target missed. Six ports with uniform random 64-byte accesses, two reads per write, on the top point's test set (tRRD 2, tFAW 10) reach 60.7% to 61.2% data-bus utilization per channel over 20,000 cycles against the target of 65%, with 80.3% to 83.2% of the ACT opportunities allowed by tRRD and tFAW used. Every master offers an AR or AW in every cycle and is held off in 81% to 92% of them, so the limit is in the controller. From the command logs, 6% to 8% of the ACTs are closed again before any CAS. The age cap of 512 cycles is reached under this load: in the scheduler's unit test of the same traffic those unused ACTs nearly vanish when the age cap is raised to 4,000 cycles, so most of them follow mode changes and precharges made for urgent entries.
   * - K44
     - ``test_qos_aging``
     - Starvation bound exceeded. Five ports at QoS 15 with 14 reads and 14 writes each in flight to random rows of channel 0 keep both queues full, while port 5 at QoS 0 keeps one read and one write in flight (AGE_LIMIT 64, AGE_CAP 512). A low-QoS write waits up to 828 cycles from AW to B against AGE_LIMIT + AGE_CAP = 576, and a write waits up to 1,167 cycles from its B to its WR against twice AGE_CAP = 1,024. Only five other writes entered the channel while that low-QoS write had aged, so the write queue stayed full and the wait comes from the few WRs issued while both queues are full rather than from the arbiter's order. The specification states neither bound, so the test uses these until it does.
   * - K48
     - ``test_sched_slow_bursts``
     - Scheduler unit cases at 4 beats per cycle (project set of point 3). In ``mode_blips_close_no_fresh_row`` urgent reads to open banks arrive every 12 cycles, closer than tRTW (16), so every write mode that the high watermark starts is ended by the next urgent read before a WR can issue. Each write mode opens the writes' row in bank 11 and the next read mode closes it by a conflict precharge for an ordinary read there, so ``acts_without_cas_a`` stops the simulation in cycle 560. Keeping a row that a mode opened for its own queue until its first CAS cures the case but lowers the ACT opportunities used in ``random_traffic_activate_share`` from at least 0.81 to 0.75, so it is not taken. Run alone, ``read_and_write_rows_in_one_bank_slow_bursts`` fails with seed 161 (3 ACTs to one bank without a CAS against the test's bound of 2) and with seed 162 (the harness finds write mode left after one write with no reason in its window, in cycle 273, not yet analysed), and passes with seed 163.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K10
     - Write latency (WL) must be at least 2 cycles
     - The write data of a WR is fetched from the write data buffer in the cycle after the WR.
   * - K11
     - Arrival order from sequence numbers is exact only while the queued entries span fewer than 8,192 arrivals
     - Sequence numbers are 14 bits and wrap. The assertion ``seq_span_a`` in ``ydm_txq`` checks in every simulation that no queued entry is 8,192 or more arrivals older than the newest piece. That the age cap keeps the span below the limit is checked only there and is not proved.
   * - K12
     - Refreshes forced at a bank's own deadline are served one bank at a time
     - Several banks falling due in one interval take about tRP + tPBR2PBR + 3 cycles each.
   * - K13
     - The port arbiter is about 34 gate levels deep before synthesis
     - Mapped alone (``make synth-port_arb``) it is about 20 cells and 760 ps from its inputs to its outputs, with 487 ps of slack under the port budgets. It passes in the channel as well, because the fast activate now leaves from the registered grant and the quota flags are registered.
   * - K14
     - Each channel has a 32 x 576 in-flight write RAM in addition to the two RAMs of the architecture's RAM table
     - It holds write data between the buffer read and the serializer for write latencies up to 63 cycles.
   * - K15
     - The simulation models of the ASAP7 register-file macros take the enables and mask bits as active high and the read data as held while the read enable is low
     - The platform's Verilog models do not match their own LEF and Liberty pin names, and the Liberty files give no polarity.
   * - K18
     - The testbench checks that control outputs are low in reset only from the second reset cycle
     - The simulator models the asynchronous reset by its falling edge. Under a random initial state the internal reset net can start low and never fall, so flops are reset only at the first clock edge in reset.
   * - K19
     - A queued write can wait without bound while reads forward from it or full writes merge into it
     - Each forward pins the latest write to its address until the copy is done, and a forward or merge decided in a cycle blocks that cycle's pick of the write. Reads to the address that arrive every other cycle and are forwarded, or full writes that merge, keep the write from issuing past the age cap, because urgency does not stop forwards or merges. The ``wait`` task of ``make formal`` finds such a trace (an entry waiting more than 32 cycles under fair picks), and the run expects that failure.
   * - K49
     - Mutant M26 (the page policy's per-bank loop removed) is stopped only by a build check
     - Its table row counts it as killed because ``dv/unit/sched`` fails, but only the formal-size build of the scheduler fails, on Verilator warnings of unused inputs, while ``test_sched`` passes. No test checks the page-policy timeout, so the mutant is in effect a survivor.
   * - K45
     - The device model's refresh count allows a lag of 8 rounds of 16 refreshes at every postpone limit
     - The allowance is the postpone limit plus the hold headroom that the 144-interval window leaves, and the two always add up to 128 credits. Debt that a controller dropped at a self-refresh exit goes unseen while it and the debt still owed stay within that allowance, so ``test_review_sr_debt`` (largest lag 4 rounds with seed 1) no longer shows on its own that debt kept through self-refresh is repaid.

Timing
------

Figures are setup slack at the slow corner (WC) on the synthesized netlist, with ideal clocks and no wire parasitics, from ``make synth-channel`` at large parameters and, for paths through the top-level glue, from ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K46
     - The scheduler's stage 2 and insertion stage 2 do not fit in one cycle: worst slack -816.2 ps, 20,174 failing endpoints in the read and write queues, the scheduler, insertion and refresh
     - The worst path starts at a port's read stream valid (``rd_req_valid_i``) and passes the channel's pending-read decode and the refresh engine's hold for an incoming read before the scheduler's maintenance and ACT decisions, the 64-entry write ACT pick and the issue stage. It reaches the WAR vectors of the write queue through insertion stage 2, which takes the picks of the same cycle. An earlier channel failed by -559.3 ps on the same route from the sequencer's command register. Not fixed.
   * - K47
     - The write data buffer RAM write address and the forward engine fail by -747.8 ps and -638.7 ps (143 endpoints)
     - They are the end of the K46 path: the slot chosen in insertion stage 2 drives the register-file macros in the cycle it is decided. Registering the buffer write in ``ydm_wrdata`` needs a bypass for a forward copy that reads the slot in the next cycle, and was not done.
   * - K70
     - The AR decode at the top feeds the channels' refresh hold in the same cycle: worst slack -1,576.8 ps in ``make synth``, 81,312 failing endpoints, all in the channels
     - The top decodes the channel of every AR handshake through the six AR address maps into ``read_soon_i``, and the refresh engine's ``maint_req_o`` is combinational from it, so the channel's K46 path starts at the top's map setting or AXI AR inputs instead of at the channel's input budget. From the AR address inputs the path fails by -1,266.6 ps, and from a port's ARREADY register by -649.7 ps. The map setting bit on the worst path also drives 180 loads without buffers before placement. Not fixed.

Model checking
--------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K20
     - The Murphi models check that the queues always drain, not that an urgent entry issues within the age cap
     - The starvation bound of the second review's case R2 is left to simulation. The models do not reach a livelock for it at their size.
   * - K21
     - The Murphi models stop at a write queue of two entries
     - A write queue of three does not finish within five minutes (``doc/protocol_models.rst``).

