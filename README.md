# Yarker-DMC

Yarker-DMC is a four-channel LPDDR5X-class memory controller for x16 devices, written in SystemVerilog for ASAP7 at 480 MHz. It has six 256-bit AXI4 ports, a reordering scheduler per channel, four operating points that can be switched at run time, and a command-level PHY interface of its own.

```
 AXI4 port 0..5                       channel 0..3
 +----------------+  64-byte pieces  +-------------------------------------------+
 | port front end |----------------->| arbiter -> read/write queues, hazards     |
 |  split, map    |                  |         -> scheduler (2 slots) -> PHY if  |--> PHY
 |  W staging     |<-- read lines ---| return buffer      write data buffer      |<-- PHY
 |  tags, R, B    |                  | timing, refresh, sequencer, counters      |
 +----------------+                  +-------------------------------------------+
 APB4 -> registers (timing sets, map, sequence table, counters)
```

## Features

- Six AXI4 slave ports with 8-bit IDs. INCR, WRAP and FIXED bursts of every size, unaligned and narrow, are split into 64-byte pieces.
- Programmable address map with XOR bank hashing. QoS arbitration with an aging bound.
- Per-channel read and write queues (64 and 48 entries in the large build) with hazard tracking, forwarding from queued writes, full-overwrite merging and arrival sequence numbers.
- First-ready, first-come scheduling with bank-group interleaving, read and write modes, an adaptive page policy and two commands per cycle.
- Per-bank refresh with postpone and pull-in, all-bank fallback, temperature derating and periodic calibration.
- Microcoded initialization, operating-point switch, power-down and self-refresh.
- Decoded command slots to the PHY with programmable RL, WL and 16, 8 or 4 beats per cycle.

## Builds

| build | channels | ports | read / write queue | file list |
|---|---|---|---|---|
| large | 4 | 6 | 64 / 48 | `rtl/ydm_large.f` |
| small | 1 | 2 | 32 / 24 | `rtl/ydm_small.f` |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys and eqy, and Python 3 with cocotb 2.1, pyuvm, cocotbext-axi, cocotbext-apb, pytest and pytest-xdist. `.ci/run` installs the Python packages and the system packages it needs (make, a C++ compiler, Perl), checks that the other tools are on PATH and runs the six CI targets. It exits non-zero if any of them fails.

The test command is `make lint elab test coverage formal mutants`. `.ci/run` runs these six targets as separate steps, with lint and elaboration beside the tests.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | every unit and top-level test (`python3 -m pytest -n auto -q dv`). Every test model is built with coverage on, and the 20,000-cycle target tests run on the large build only |
| `make coverage` | merges the coverage data of the last `make test` (running it first if there is none) and fails below 90% of RTL lines or branches, or on a missed cover point without a listed reason |
| `make formal` | the SymbiYosys proofs of the queues and hazard tracker at the formal size |
| `make mutants` | applies each deliberate test bug of `dv/mutants/table.csv` to a copy of the RTL and runs its unit test (`dv/mutants/README.md`) |

These targets are not run in CI:

| target | what it runs |
|---|---|
| `make model` | the Murphi models of the queue ordering rules (needs rumur) |
| `make synth` | synthesis of a channel, a port and the top-level glue at large parameters with the OpenROAD flow scripts on ASAP7, and timing of the large build linked from them |
| `make synth-units` | synthesis and timing of a channel and a port at large parameters and of the register blocks, one unit at a time (`make synth-channel` and so on) |
| `make pnr` | place and route of selected units from one config and SDC in `syn/` |

`YDM_JOBS` sets the compile jobs of the shared top-level builds, and `YDM_COVERAGE=0` builds the test models without coverage.

### CI time

CI aims at half an hour on eight cores and must stay well inside 120 minutes on two. `.ci/run` runs lint and elaboration beside the tests, shares one compiled model per top-level build among its tests, and uses that coverage build for `make coverage`. Each step's time is written to `build/ci_times.txt`.

| machine | step | time |
|---|---|---|
| eight cores, clean clone, a few other builds running | `make lint` (beside the tests) | 249 s |
| same | `make elab` (beside the tests) | 834 s |
| same | `make test` | 1,588 s |
| same | `make coverage` | 13 s |
| same | `make formal` | 160 s |
| same | `make mutants` | 540 s |
| same | whole CI, `make coverage` failing at 89.7% of lines (K1) | 2,301 s |
| two cores | whole CI | not measured, about 110 minutes by CPU time (K5) |

## Documents

- `doc/interface.rst`: ports, registers and protocol, the reference for verification
- `doc/architecture.rst`: microarchitecture
- `doc/verification.rst`: test plan and cover points
- `doc/design_review.rst`: design review findings and their tests
- `doc/known_issues.rst`: missing features, failing tests and missed targets
- `sw/include/ydm_regs.h`: register header for software

## Measured results

Every figure was measured on the large build by `make test`, in the test named, from the device model's view of the PHY interface. The counters agree where the test also reads them. The timing sets are the project's own test sets in `dv/tests/cases/timing_sets.json` (listed in `doc/verification.rst`), and each figure names the point it ran at and the values that bound it.

| target | requirement | measured | timing set | test |
|---|---|---|---|---|
| sequential 64-byte reads, one port, one channel, refresh running, 20,000 cycles | at least 90% data-bus utilization | 100% | point 0: tCCD_S 2, RL 12, tREFI 1,872, tRFCpb 68 | `test_target_sequential` |
| six ports, uniform random 64-byte accesses, two reads per write | at least 65% per channel | 60.7% to 61.2%, with 80.3% to 83.2% of the ACT opportunities used (missed, K33) | point 0: tRRD 2, tFAW 10, tRCD 9, tRP 9, tRAS 21 | `test_target_random` |
| operating-point switch with full queues, beyond drain and PHY lock | at most 150 cycles | 81 cycles | point 0 to point 1, PHY lock 300 cycles | `test_switch_full_queues` |
| idle read to a closed bank, AR handshake to first R beat | at most RL + 14 = 26 cycles | 26 cycles in 29 of 30 samples, 29 in one where a REFPB of another bank issues in the cycle of the AR handshake (missed, K32) | point 0: RL 12, tRCD 9, tPBR2ACT 4 | `test_target_idle_latency` |

### Timing at the slow corner

Synthesis uses the OpenROAD flow scripts on ASAP7 with the slow-corner (WC) libraries, the 2,083 ps clock and the port budgets of `syn/constraints.sdc` (20% of the period on every input and output). The timing is taken on the synthesized netlist with ideal clocks and no wire parasitics. Each figure names the make target that measured it.

The large build is not synthesized in one run, because the slang frontend gives every instance a module of its own and a whole run did not reach technology mapping in 90 minutes. `make synth` synthesizes one channel and one port at large parameters and the top-level glue (`make synth-glue`, which holds the registers, the coordinator, the six AR address maps, the reset synchronizer and the wiring, with the channels and ports as black boxes). It then links the three netlists into the full large build and times it with the same SDC, so the paths from the ports and the AXI inputs through the glue into the channels are timed cell by cell. Every channel and every port copy uses the netlist synthesized with index 0. The copies differ only in the 2-bit or 3-bit constant that a piece's channel or port field is compared with, so the assembly is used for timing and is never simulated.

| design | make target | cells | area (µm²) | worst setup slack (WC) | failing endpoints |
|---|---|---|---|---|---|
| large build, assembled | `make synth` | 1,488,274 (120 macros) | 212,964.5 | -1,576.8 ps | 81,312 |
| top-level glue (registers, coordinator, AR maps, reset synchronizer) | `make synth-glue` | 31,758 | 3,867.7 | above +208 ps at its own endpoints | 0 |
| channel | `make synth-channel` | 277,399 | 40,072.7 | -816.2 ps | 20,317 |
| port | `make synth-port` | 57,820 | 7,909.4 | +455.4 ps | 0 |
| registers | `make synth-regs` | 24,369 | 3,157.6 | +1,153.6 ps | 0 |
| operating-point coordinator | `make synth-opctl` | 97 | 14.3 | +1,197.9 ps | 0 |

The glue's slack and failing endpoints are taken from the assembled run, because the glue alone has black boxes on both sides of its paths. Every failing endpoint of the assembly is in a channel. Of its cells, 7,200 are the six AR address maps and 51 are the top's own wiring logic. The channel figures are from the current RTL. An earlier revision of the channel (269,471 cells) had a worst slack of -559.3 ps, and the paths from the port streams then passed. The registers and the coordinator were measured alone on an earlier revision.

Failing endpoints of the channel by unit, from `make synth-channel`:

| unit | failing endpoints | worst slack (WC) |
|---|---|---|
| write queue (`u_txq.u_wr`) | 11,623 | -816.2 ps |
| write queue age matrix (`u_txq.u_wr.u_age`) | 1,128 | -756.5 ps |
| write data buffer RAM (`u_wrdata.u_buffer`) | 54 | -747.8 ps |
| read queue (`u_txq.u_rd`) | 5,063 | -713.7 ps |
| scheduler mode (`u_sched.u_mode`) | 34 | -697.4 ps |
| read queue age matrix (`u_txq.u_rd.u_age`) | 2,016 | -672.1 ps |
| write data forward engine (`u_wrdata`) | 89 | -638.7 ps |
| scheduler issue (`u_sched.u_issue`) | 240 | -578.7 ps |
| insertion (`u_txq.u_ins`) | 51 | -486.7 ps |
| refresh (`u_refresh`) | 16 | -328.2 ps |
| scheduler (`u_sched`) | 3 | -240.7 ps |

The worst path of the channel starts at a port's read stream valid (`rd_req_valid_i`), passes the channel's pending-read decode, the refresh engine's hold for an incoming read, the scheduler's maintenance and ACT decisions, the 64-entry write ACT pick and the issue stage, and ends in the WAR vectors of the write queue through insertion stage 2. The same path from `read_soon_i` fails by -773.4 ps. Inputs of the port and the channel that are not in this path pass, for example:

| path | make target | worst setup slack (WC) |
|---|---|---|
| port read and write streams (`rd_req_valid_i`, `rd_req_i`) | `make synth-channel` | -816.2 ps, -807.4 ps |
| AR decode for the refresh hold (`read_soon_i`) | `make synth-channel` | -773.4 ps |
| PHY read data (`phy_rddata_i`) to the fill outputs | `make synth-channel` | +1,035.7 ps |
| PHY read valid (`phy_rddata_valid_i`) | `make synth-channel` | +1,234.0 ps |
| AXI AR (`ar_i`) through the splitter to the stream head | `make synth-port` | +455.4 ps |
| channel grant (`rd_gnt_i`) into the port | `make synth-port` | +1,383.2 ps |

The assembled run reports the worst path of every endpoint with less than 208 ps (10% of the period) of slack, grouped by the blocks where it starts and ends. Searching from a chosen set of startpoints repeats the arrival search over 1.5 million cells, so only two such searches are made, from the AXI AR inputs and from the ports' registers.

| from | to | failing endpoints | worst setup slack (WC) | worst path | make target |
|---|---|---|---|---|---|
| glue | channels | 81,312 | -1,576.8 ps | map setting (`u_regs/cfg_o[482]`) through the AR address map of port 3 and the `read_soon` decode into the channel's refresh hold, scheduler and insertion stage 2, ending in the write queue's WAR vectors | `make synth` |
| AXI AR inputs (`s_axi_ar_i`) | channels | not counted | -1,266.6 ps | AR address through the AR address map and the `read_soon` decode into the channel's refresh hold, ending in the same WAR vectors | `make synth` |
| ports | channels | not counted | -649.7 ps | a port's ARREADY register (`ar_ready_q`) through the `read_soon` decode into the same route | `make synth` |
| channels | ports | 0 | +100.9 ps | PHY read order FIFO pointer to a port's R sequencer | `make synth` |
| channels | channels | 0 | +116.7 ps | insertion stage 2 valid to the return buffer quota flags | `make synth` |

The path from the map setting carries about 660 ps of unbuffered fanout, because one inverter in the register block drives 180 loads before placement. The rest of it, like the paths from the AR inputs and from ARREADY, is the K46 path of the channel, which starts at the top's AR decode instead of at the channel's `read_soon_i` budget (K70). The channel's input budget of 20% of the period does not hold for `read_soon_i`, because its decode is combinational from the AXI inputs at the top.

Timing closure at 480 MHz has not been shown (K4, K46, K47 and K70 in `doc/known_issues.rst`).

### Layout

`make pnr-<unit>` runs the stock flow to the end on one unit of `PNR_UNITS` (`syn/Makefile.inc`) with the same config and SDC, and `syn/pnr_check.tcl` then checks the routed design with wire parasitics and propagated clocks. A unit passes with every net routed, no router DRC violation and no negative setup or hold slack at the slow (WC) and fast (BC) corners. `make pnr` runs every unit of the list. The units below were run one at a time.

| unit | make target | cells after synthesis | unrouted nets | router violations | setup slack WC / BC | hold slack WC / BC |
|---|---|---|---|---|---|---|
| operating-point coordinator | `make pnr-opctl` | 97 | 0 | 0 | +1,143.1 / +1,197.4 ps | +82.8 / +37.5 ps |
| counters | `make pnr-counters` | 4,358 | 0 | 0 | +1,277.1 / +1,503.6 ps | +48.8 / +37.0 ps |
| refresh engine | `make pnr-refresh` | 5,968 | 0 | 0 | +323.6 / +1,061.6 ps | +83.9 / +37.3 ps |

The other units of the list have not been laid out. The large build passes no layout, because its channel fails setup already after synthesis.
