# Mutants

The rows of `mutants.tsv` are deliberate test bugs: each is a one-line fault applied to a copy of the tree under `build/mutants/`, never to the product, and run against the test named in its row. `draw_mutants.py` drew the lines with `shuf` from a seed per unit, half from control lines where the unit has enough, and took each fault from its fixed operator list. Rows are only ever added. A row leaves the table only when it does not build or its line is gone.

`make mutants` runs every row. A row whose test is `eqy` is a mutant proved equivalent to the design by `prove_equivalent.sh`, so no test can catch it. A mutant is killed when its test fails, including by its cycle watchdog; a build error or a wall-clock time-out is no kill. A row listed in `waivers.tsv` is not run and counts as neither passed nor failed. At most two rows may be waived, each with its reason there, and a run with more fails.
