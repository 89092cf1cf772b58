# Mutants

`table.csv` lists deliberate test bugs: one-line faults applied to a copy of `rtl/`, never to the product, to show that the named test catches them. `draw.py` drew the lines once with shuf from a fixed random source and picked each fault from its fixed operator list. Later draws only add rows. `run.py` applies each row to a copy under `build/mutants/` and runs its test. A build error or a lost line is never counted as a kill.
