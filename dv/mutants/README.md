# Mutants

`table.csv` lists deliberate test bugs: one-line faults applied to a copy of `rtl/`, never to the product, to show that the named test catches them. `draw.py` drew the lines once with shuf from a fixed random source and picked each fault from its fixed operator list, half of them on control lines. The table was committed before any run. A row leaves it only if it does not build or its line is gone, and later draws only add rows.

`make mutants` runs `run.py`, which applies each row to its own copy under `build/mutants/` and runs the test folder named in the row with pytest, stopping at the first failure. Lines move while the RTL is edited, so the old text is looked up in its file rather than by line number. It is taken when it is the only copy in the file, or the copy nearest the listed line within 60 lines. A copy that does not pass Verilator on the small build, or whose unit harness does not compile, does not build.

| result | meaning | counts as |
|---|---|---|
| killed | the test failed, the testbench's cycle watchdog included | kill |
| survived | the test passed | failure of `make mutants`, unless waived in `waivers.csv` |
| does not build | the copy does not compile | failure of `make mutants`, and the row leaves the table |
| time-out | the test ran past the wall-clock limit (30 minutes) | failure of `make mutants` |
| line gone | the old text is no longer in the file | reported, and the row leaves the table |

A survivor gets a new test or is proved equivalent with eqy. At most two survivors may be waived, each with its reason in `waivers.csv`. The results of each run are written to `build/mutants/results.csv`.

## Results

RESULTS_TABLE
