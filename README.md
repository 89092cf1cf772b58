# Yarker-DMC

Yarker-DMC is a four-channel LPDDR5X-class memory controller for x16 devices, written in SystemVerilog for ASAP7 at 480 MHz. It has six 256-bit AXI4 ports, a reordering scheduler per channel, four operating points that can be switched at run time, inline ECC, and a command-level PHY interface of its own.

```
 AXI4 port 0..5                       channel 0..3
 +----------------+  64-byte pieces  +-------------------------------------------+
 | port front end |----------------->| arbiter -> read/write queues, hazards     |
 |  split, map    |                  |         -> scheduler (2 slots) -> PHY if  |--> PHY
 |  W staging     |<-- read lines ---| return buffer      write data buffer      |<-- PHY
 |  tags, R, B    |                  | timing, refresh, sequencer, counters      |
 |                |                  | ECC cache, encode, decode, zero fill      |
 +----------------+                  +-------------------------------------------+
 APB4 -> registers (timing sets, map, sequence table, ECC, counters)
```

Release 1.0 is revision `42d2d5a`. Release 1.1, not yet made, adds inline ECC (interface specification, "Inline ECC"), which is off after reset. Both are described in the [release notes](doc/release_notes.rst). Inline ECC is built and runs in the unit and top-level tests and in the gate-level check. With it built, the channel and the assembled large build meet 480 MHz after synthesis at the slow corner, whatever `ECC_EN` holds, and with it off the controller behaves as release 1.0 apart from the faults of release 1.0 mended since (release notes, Fixed from release 1.0). Release 1.1 waits for the layout of the ECC cache (K4).

## Features

- Six AXI4 slave ports with 8-bit IDs. INCR, WRAP and FIXED bursts of every size, unaligned and narrow, are split into 64-byte pieces.
- Programmable address map with XOR bank hashing. QoS arbitration in which aged stream heads are granted in the order they aged, and a stated aging bound for every read and write burst.
- Per-channel read and write queues (64 and 48 entries in the large build) with hazard tracking, forwarding from queued writes, full-overwrite merging and arrival sequence numbers.
- First-ready, first-come scheduling with bank-group interleaving, read and write modes, an adaptive page policy and two commands per cycle.
- Forward progress within a stated bound: the oldest urgent entry of a channel holds its mode and alone may close a row early, every row opened by a queue ACT is kept for its CAS, a change of mode that has opened a row is kept, and ages stop while a sequence or PHY hold owns the command bus.
- Per-bank refresh with postpone and pull-in, all-bank fallback, temperature derating and periodic calibration. Refresh goes on while a drained channel waits for a switch, no PHY hold starts above the postpone limit, and the excess of a hold is repaid by a stated cycle.
- Microcoded initialization, operating-point switch, power-down and self-refresh.
- Decoded command slots to the PHY with programmable RL, WL and 16, 8 or 4 beats per cycle.
- Inline ECC, a static setting. A (72,64) SECDED code protects every 64-bit word, with the check bytes in the last eighth of every row. Each channel caches 16 check pieces and gathers the check bytes of a group's writes into one check WR. Partial words are filled and merged, uncorrectable words are poisoned, and errors are corrected, counted, logged and signalled by an interrupt. The memory is zero-filled at initialization.

## Builds

| build | channels | ports | read / write queue | file list |
|---|---|---|---|---|
| large | 4 | 6 | 64 / 48 | `rtl/ydm_large.f` |
| small | 1 | 2 | 32 / 24 | `rtl/ydm_small.f` |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and eqy, and Python 3 with cocotb 2.1, pyuvm, cocotbext-axi, cocotbext-apb, pytest and pytest-xdist. `.ci/run` installs the Python packages and the system packages it needs (make, a C++ compiler, Perl), checks that the other tools are on PATH and runs the six CI targets as separate steps. It exits non-zero if any of them fails.

The test command is `make lint elab test coverage formal mutants`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | every unit and top-level test (`python3 -m pytest -n auto -q --durations=20 dv`), including the target measurements |
| `make coverage` | merges the coverage data of the last `make test` (running it first if there is none) and fails below 90% of RTL lines or branches, or on a missed cover point without a listed reason |
| `make formal` | the SymbiYosys proofs of the queues and hazard tracker at the formal size, a bounded check of their hazard rules with inline ECC on, and the proofs of the inline ECC codec |
| `make mutants` | applies each deliberate test bug of `dv/mutants/table.csv` to a copy of the RTL and runs its unit test (`dv/mutants/README.md`) |

These targets are not run in CI:

| target | what it runs |
|---|---|
| `make model` | the Murphi models of the queue ordering rules and the scheduler pipeline (needs rumur) |
| `make sweep` | the repeats of CI tests that `make test` leaves out, four runs of `test_progress_sweep` at other seeds and points and `test_refresh_limit_per_bank[large]` (`doc/verification.rst`, CI runs) |
| `make synth` | synthesis of a channel, a port and the top-level glue at large parameters with the OpenROAD flow scripts on ASAP7, and timing of the large build linked from them |
| `make synth-units` | synthesis and timing of a channel and a port at large parameters and of the register blocks, one unit at a time (`make synth-channel` and so on) |
| `make pnr` | place and route of selected units from one config and SDC in `syn/` |
| `make gls` | synthesis of the small build and the gate-level check of its netlist (a start from X and two top-level tests, one with inline ECC on) |

`YDM_JOBS` sets the compile jobs of the shared top-level builds, and `YDM_COVERAGE=0` builds the test models without coverage. The durations of the last CI runs are listed in `doc/verification.rst` (CI runs).

## Documents

- `doc/interface.rst`: ports, registers and protocol, the reference for verification
- `doc/architecture.rst`: microarchitecture
- `doc/verification.rst`: test plan, cover points, and the records of the synthesis, layout, gate-level and CI runs
- `doc/design_review.rst`: design review findings and their tests
- `doc/protocol_models.rst`: the Murphi models, their sizes, counterexamples and the rules they gave the RTL
- `doc/known_issues.rst`: missing features, layout misses, failing tests, missed targets and weaknesses
- `doc/release_notes.rst`: contents, measured figures, layout state and known issues of release 1.0, and what release 1.1 adds
- `sw/include/ydm_regs.h`: register header for software

The known-issues list is `doc/known_issues.rst`. Its ids (K4, K32 and so on) are cited below, and every failing test of `make test` is an expected failure that names its line there.

## Measured results

Every target was measured on the large build with inline ECC off, in the test named, from the device model's view of the PHY interface. The counters agree where the test also reads them. The timing sets are the project's own test sets in `dv/tests/cases/timing_sets.json`, with core timings rounded up from nanoseconds at 480 MHz and CK-based minimums at the CK of each point (listed in `doc/verification.rst`, Test timing sets).

| target | requirement | measured | timing set | make target | test |
|---|---|---|---|---|---|
| sequential 64-byte reads, one port, one channel, refresh running, 20,000 cycles | at least 90% data-bus utilization | 100% | point 0: tCCD_S 2, RL 12, tREFI 1,872, tRFCpb 68. Map: `COL_POS` 2, `BG_POS0` 0, `BG_POS1` 1, `BA_POS0` 8, `BA_POS1` 9, `ROW_POS` 12 and the reset channel positions, so consecutive pieces take the four bank groups in turn | `make test` | `test_target_sequential` |
| six ports, uniform random 64-byte accesses, two reads per write | at least 65% per channel | 60.7% to 61.3% (missed, K101) in the test's one stream (IDs 0 to 15 in turn and the fixed order read, read, write at each port), with 91.0% to 91.9% of the ACT opportunities used, at the scheduler settings recommended for bandwidth | point 0: tRRD 3, tFAW 10, tRCD 9, tRP 9, tRAS 21 | `make test` | `test_target_random` |
| operating-point switch with full queues, beyond drain and PHY lock | at most 150 cycles | 135 cycles, with the debt above the postpone limit at the request, and 135 cycles with the switch requested while a PHY update holds the bus (`test_switch_full_queues_in_hold`). A refresh in progress at the request adds the rest of its tRFCab, 172 cycles after a repayment REFAB (missed, K84) | point 0 to point 1, PHY lock 300 cycles | `make test` | `test_switch_full_queues` |
| idle read to a closed bank, AR handshake to first R beat | at most RL + 14 = 26 cycles | 26 cycles in 29 of 30 samples, 29 in one where a REFPB of another bank issues in the cycle of the AR handshake (missed, K32) | point 0: RL 12, tRCD 9, tPBR2ACT 4 | `make test` | `test_target_idle_latency` |

### Inline ECC traffic

No target is set for these figures. They were measured with `ECC_EN` set on the large build at point 0, on the RTL of `8658f0d`, over windows of 3,000 cycles, from the counters (`BUSY` over `CYCLES`, and the check CASes per data CAS as the interface specification's "Commands at the PHY" defines them). The devices start with a valid code everywhere, so no zero fill runs. Utilization counts the check CASes as busy cycles.

| traffic | data-bus utilization | check RDs per data RD | check WRs per data WR | make target | test |
|---|---|---|---|---|---|
| sequential 64-byte reads, one port, one channel, refresh running | 100% | 0.124 | | `make test` | `test_ecc_sequential_stream` |
| sequential 64-byte writes, one port, one channel, refresh running | 100% | | 0.126 | `make test` | `test_ecc_sequential_stream` |
| six ports, uniform random 64-byte accesses, two reads per write | 78.4% to 86.0% per channel | 0.998 to 1.008 | 0.996 to 1.000 | `make test` | `test_ecc_random_traffic` |

One port streaming sequential 64-byte writes that each leave one byte of one word unwritten, so that every write needs a fill and a merge, keeps 34.0% of channel 0's data bus busy at point 0 with the reset `FILL_LINES` of 4, with 0.990 fills per data WR over a window of 4,000 cycles (`make test`, `test_ecc_partial_stream`, at `476c005`). No target is set for it.

### Timing at the slow corner

Synthesis uses the OpenROAD flow scripts on ASAP7 with the slow-corner (WC) libraries, the 2,083 ps clock and the port budgets of `syn/constraints.sdc` (20% of the period on every input and output, with one unit budget that applies to the tag table's layout alone). Timing is taken on the synthesized netlist with ideal clocks and no wire parasitics. The large build is timed as an assembly of separately synthesized netlists (`doc/verification.rst`, Synthesis and layout runs).

| design | revision | make target | cells | area (µm²) | worst setup slack (WC) | failing endpoints |
|---|---|---|---|---|---|---|
| large build, assembled | `5c45420` | `make synth` | 2,426,314 (120 macros) | 335,243.5 | +41.7 ps | 0 |
| large build, assembled | `1f5fc9b` | `make synth` | 2,426,538 (120 macros) | 335,254.8 | +41.4 ps | 0 |
| channel | `5c45420` | `make synth-channel` | 509,472 (30 macros) | 70,738.2 | +55.1 ps | 0 |
| channel | `1f5fc9b` | `make synth-channel` | 509,528 (30 macros) | 70,741.1 | +55.1 ps | 0 |
| port | `5c45420` | `make synth` | 58,795 | 8,003.0 | no failing endpoint in the assembly | 0 |
| top-level glue | `5c45420` | `make synth` | 35,666 | 4,272.8 | no failing endpoint in the assembly | 0 |
| port arbiter | `1a7a221` | `make synth-port_arb` | 4,520 | 574.9 | +377.2 ps | 0 |
| refresh engine, with the urgent threshold | `35ad4cb` | `make synth-refresh` | 7,250 | 832.1 | +604.8 ps | 0 |

With inline ECC built, the channel and the assembled large build meet 480 MHz at the slow corner after synthesis. The channel at `5c45420` meets it with +55.1 ps, on a path from the refresh engine's hold bank into the write queue's count. The assembly at `5c45420` meets it with +41.7 ps. Its tightest path runs from a port's read request (`s_axi_arvalid_i`, with its 20% input budget) through the channel's fast path into the scheduler's mask of the previous cycle's ACTs, and the tightest path from a channel into a port has +136.8 ps. The read fill's cut-through path into the ports, which missed by 416.8 ps at `cfe6e92`, now starts at flops: the PHY interface's in-order FIFO presents its head from a register, a read fill carries its fill bit from its RD instead of a lookup of its line, and the selects that reach the ports come from nine flop copies of the fill valid (`doc/architecture.rst`, Read path). At `919a65c`, the RTL of release 1.0, the assembled large build met the clock with +80.2 ps and the channel with +101.3 ps (release notes). The port arbiter and the refresh engine were last synthesized alone at the revisions given. At `10cf268` the channel and the large build missed the clock by 37 ps on a path from insertion stage 2 through the port arbiter to the return buffer's quota flags, which the return buffer now forms on both sides of the grant. The earlier runs are listed in `doc/verification.rst` (Synthesis and layout runs). No timing exception is set apart from the false path on the asynchronous assertion of `rst_ni` at the top, which the reset synchronizer re-times. The registers and the operating-point coordinator are timed inside the glue of the assembly.

### Layout

`make pnr-<unit>` runs the stock flow to the end on one unit of `PNR_UNITS` (`syn/Makefile.inc`) with the same config and SDC, and `syn/pnr_check.tcl` then checks the routed design with wire parasitics and propagated clocks. A unit passes with every net routed, no router DRC violation and no negative setup or hold slack at the slow (WC) and fast (BC) corners. `make pnr` runs every unit of the list. The tag table's `ct_walk_o` has an output budget of 15% of the period instead of 20%, because it is loaded straight into the R sequencer's `walk_q` register, which takes about 140 ps of it with setup before placement. The PHY interface's RTL has changed since its laid-out revision only inside its assertion block, which synthesis leaves out.

| unit | parameters | cells after synthesis | core area (µm²) | setup slack WC / BC | hold slack WC / BC | router violations | make target | revision |
|---|---|---|---|---|---|---|---|---|
| operating-point coordinator | `NUM_CHANNELS` 4, `NUM_PORTS` 6 | 95 | 33.1 | +1,086.6 / +1,173.5 ps | +80.4 / +35.8 ps | 0 | `make pnr-opctl` | `d683075` |
| counters | `RDQ_DEPTH` 64, `WRQ_DEPTH` 48 | 4,358 | not recorded | +1,277.1 / +1,503.6 ps | +48.8 / +37.0 ps | 0 | `make pnr-counters` | `9c405f0` |
| refresh engine | none | 7,475 | 5,727.6 | +230.3 / +1,006.7 ps | +79.2 / +34.8 ps | 0 | `make pnr-refresh` | `1f5fc9b` |
| address map | `NUM_CHANNELS` 4 | 1,557 | 369.6 | +591.5 / +950.9 ps | +280.4 / +243.7 ps | 0 | `make pnr-addr_map` | `f1bcf95` |
| B response FIFO | `DEPTH` 4 | 284 | 96.6 | +1,210.7 / +1,460.4 ps | +89.8 / +40.8 ps | 0 | `make pnr-port_bresp` | `9c405f0` |
| sequencer | `CHANNEL_INDEX` 0 | 5,703 | 6,482.5 | +613.4 / +1,098.7 ps | +86.9 / +38.9 ps | 0 | `make pnr-seq` | `5c45420` |
| W staging | defaults | 14,571 | 5,050.1 | +531.4 / +1,128.7 ps | +50.7 / +38.9 ps | 0 | `make pnr-port_wstage` | `20c5357` |
| burst splitter | defaults | 1,304 | 359.3 | +43.6 / +695.5 ps | +82.6 / +37.2 ps | 0 | `make pnr-port_split` | `95ad5f7` |
| port arbiter | `NUM_PORTS` 6 | 6,765 | 2,662.3 | +51.9 / +700.2 ps | +87.4 / +39.1 ps | 0 | `make pnr-port_arb` | `f1bcf95` |
| timing engine | defaults | 14,078 | 5,023.3 | +391.4 / +857.7 ps | +44.3 / +32.2 ps | 0 | `make pnr-timing` | `d683075` |
| PHY interface | none | 57,915 | 19,598.6 | +196.7 / +765.6 ps | +71.6 / +30.2 ps | 0 | `make pnr-phy_if` | `1f5fc9b` |
| read return path | defaults, eight `fakeregfile_64x64` macros | 4,473 | 9,364.0 | +550.2 / +906.7 ps | +57.4 / +40.3 ps | 0 | `make pnr-rdret` | `46496ff` |
| R sequencer | `NUM_CHANNELS` 4 | 9,796 | 3,697.1 | +492.6 / +1,078.1 ps | +45.0 / +37.8 ps | 0 | `make pnr-port_rseq` | `f1bcf95` |
| queues at reduced depths | `RDQ_DEPTH` 16, `WRQ_DEPTH` 12 | 25,849 | 10,610.0 | +425.1 / +1,027.2 ps | +64.2 / +36.7 ps | 0 | `make pnr-txq_reduced` | `d683075` |
| scheduler at reduced depths | `RDQ_DEPTH` 16, `WRQ_DEPTH` 12 | 22,027 | 7,155.6 | +72.0 / +680.4 ps | +37.4 / +34.4 ps | 0 | `make pnr-sched_reduced` | `d683075` |
| registers | `NUM_CHANNELS` 4, `NUM_PORTS` 6, `RDQ_DEPTH` 64, `WRQ_DEPTH` 48 | 26,361 | 9,669.6 | +623.8 / +1,121.3 ps | +52.7 / +38.3 ps | 0 | `make pnr-regs` | `f1bcf95` |
| write data path | defaults, nine `fakeregfile_64x64` and thirteen `fakeregfile_32x46` macros | 27,094 | 16,894.3 | +399.7 / +824.6 ps | +42.7 / +15.8 ps | 0 | `make pnr-wrdata` | `46496ff` |
| tag table | `PORT_INDEX` 0, `NUM_CHANNELS` 4 | 26,563 | 10,377.7 | +26.7 / +703.8 ps | +60.7 / +36.5 ps | 0 | `make pnr-port_tags` | `209cfdf` |
| ECC cache | defaults (`MAX_READS` 64) | 53,437 | 18,239.6 | +450.7 / +891.0 ps | +81.5 / +36.4 ps | 0 | `make pnr-ecc_cache` | `209cfdf` |
| ECC decoder, one 256-bit beat | defaults (one-bit tag) | 3,313 | 1,104.7 | +768.8 / +1,009.1 ps | +84.3 / +37.8 ps | 0 | `make pnr-ecc_dec` | `c3aecf1` |
| ECC encoder, one piece | defaults (registered check bytes) | 1,330 | 541.7 | +1,343.3 / +1,524.7 ps | +100.7 / +49.7 ps | 0 | `make pnr-ecc_enc` | `c3aecf1` |
| ECC merge step | defaults (`WRQ_DEPTH` 48) | 14,551 | 5,138.7 | +594.9 / +1,162.9 ps | +41.7 / +37.9 ps | 0 | `make pnr-ecc_merge` | `46496ff` |
| check WR unit at reduced depth | `WRQ_DEPTH` 12 | 16,186 | 5,053.9 | +201.0 / +737.2 ps | +48.1 / +47.6 ps | 0 | `make pnr-ecc_wcheck_reduced` | `46496ff` |

Every unit in the table has no unrouted net. The PHY interface, the read return path and the R sequencer place a pin on every track of four layers, and the reduced queues, the reduced scheduler, the registers and the write data path on every second track of those layers, so their dies are sized by their cells rather than by their pins. The reduced scheduler's cells are padded by two sites in global placement and one in detailed placement. The first two rows were checked before the DRC report's lines and the router's count were compared. A revision in the last column is the one laid out, or for runs made before revisions were noted, the commit that recorded the run. `syn/layout_sources.py <unit> <revision>` elaborates a unit at a revision and at the current one and lists the source files of its hierarchy and whether each differs. Every unit is laid out whole at its default parameters, which are those of the large build, except three that are past 40,000 cells at full size: the scheduler and the queues are laid out at 16 read and 12 write entries (`sched_reduced` and `txq_reduced`) and the check WR unit at 12 write entries (`ecc_wcheck_reduced`). The ECC cache (53,437 cells) and the PHY interface (57,482 cells) are laid out whole. The write data path's register files are placed by hand in columns in the middle of its core (`syn/wrdata_macros.tcl`), its clock pin is kept to the middle of the top edge (`syn/wrdata_pins.tcl`), and its hold repair aims 20 ps above zero slack. The tag table's cells are spread over a 35% core, with the output budget above and a timing repair that aims 50 ps above zero slack. The detailed routers of the PHY interface and the ECC cache need 17.7 GB (with two threads) and 16.6 GB, so each is run with no other large job beside it (`doc/verification.rst`, Synthesis and layout runs). The assembled large build is timed by `make synth` and is not laid out whole (K4).

The unit layouts share one SDC, so they leave three things about the assembled build unshown. Every unit input and output has a maximum delay of 20% of the period (416.6 ps), so each half of a path from one laid-out unit into another is checked against 1,666.4 ps and the two halves together against 3,332.8 ps, not against the 2,083 ps period. Such paths are timed whole only by `make synth`, with ideal clocks and no wire parasitics. For hold, each unit assumes that its inputs change no earlier than 208.3 ps (10% of the period) after its clock edge, while the sending unit is checked with a minimum output delay of 0. A path across a unit boundary is therefore not checked for hold where the sender's earliest output, plus the clock skew between the two units, comes sooner than 208.3 ps. At the fast corner the write data path's own clock tree reached its flops 188 to 239 ps after the clock pin, and no clock tree spans two units in any run. Finally, recovery and removal of the synchronized reset are timed in each unit layout from that unit's `rst_ni` input, with the same 20% budget, but the report of the assembled build turns them off (`syn/data_pins_only.tcl`), because the reset fans out unbuffered before placement, so the reset net from the top's synchronizer to the units is timed in no run. These are listed in K4.

### Gate-level check

`make gls` synthesizes the small build with the same config and runs `syn/gls/run.py` on the netlist in Icarus Verilog 13, with every flop starting at X. The cells are simulated with the flow's ASAP7 RVT models and the register-file macros with the project's own models in `rtl/prim/asap7`. The figures below are of `1f5fc9b`, with inline ECC built, and the run took 45 minutes beside layout runs. The sequencer's idle count during a PHY hold (`5c45420`) changed later and has not been through `make gls`.

| check | result | make target | test |
|---|---|---|---|
| synthesis of the small build | 461,069 cells, 64,714.6 µm², 34 register-file macros | `make gls` | synthesis only |
| start from X | passed, every control output known in each of 400 cycles after reset is released | `make gls` | `syn/gls/ydm_gls_x.sv` |
| initialization, then eight 64-byte writes and twelve 64-byte reads on each of the two ports | passed in 729 cycles, every one of the 24 reads matching the reference model | `make gls` | `NetlistInitTraffic` (`syn/gls/gls_tests.py`) |
| inline ECC on, zero fill of one row, then random whole and partial writes and reads on both ports over three ECC groups | passed in 3,159 cycles, every one of the 43 read pieces and the 896 written pieces in the device model matching the reference model, with no ECC command rule broken | `make gls` | `NetlistEccTraffic` (`syn/gls/gls_tests.py`) |
