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

The test command is `make lint elab test coverage formal mutants`, which is what `.ci/run` runs.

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
| `make synth` | synthesis of the large build with the OpenROAD flow scripts on ASAP7 |
| `make pnr` | place and route of selected units from one config and SDC in `syn/` |

`YDM_JOBS` sets the compile jobs of the shared top-level builds, and `YDM_COVERAGE=0` builds the test models without coverage.

CI_TIME_TABLE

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
| sequential 64-byte reads, one port, one channel, refresh running, 20,000 cycles | at least 90% data-bus utilization | 99.1% | point 0: tCCD_S 2, RL 12, tREFI 1,872, tRFCpb 68 | `test_target_sequential` |
| six ports, uniform random 64-byte accesses, two reads per write | at least 65% per channel | 55.0% to 56.1%, with 76.7% to 80.4% of the ACT opportunities used (missed, K33) | point 0: tRRD 2, tFAW 10, tRCD 9, tRP 9, tRAS 21 | `test_target_random` |
| operating-point switch with full queues, beyond drain and PHY lock | at most 150 cycles | 5,251 cycles (missed, K41) | point 0 to point 1, PHY lock 300 cycles | `test_switch_full_queues` |
| idle read to a closed bank, AR handshake to first R beat | at most RL + 14 = 26 cycles | 26 cycles in 29 of 31 samples, 30 cycles in two (missed, K32) | point 0: RL 12, tRCD 9, tPBR2ACT 4 | `test_target_idle_latency` |

Timing closure at 480 MHz has not been shown yet (K4 in `doc/known_issues.rst`).
