# Mutants

The rows of `mutants.tsv` are deliberate test bugs: each is a one-line fault applied to a copy of the tree, never to the product, and run against the test named in its row. `draw_mutants.py` draws the lines with `shuf`, half from control lines where the unit has enough, and takes each fault from its fixed operator list. Its seed is the unit name unless `--seed` names another, and every draw is logged in `draws.tsv` with its seed, unit, count, test, files and the rows it added. Draws made before that log seeded `shuf` with the unit name. Rows are only ever added. A row leaves the table only when it does not build or its line is gone.

`make mutants` runs every row. A row whose test is `eqy` is a mutant proved equivalent to the design by `prove_equivalent.sh`, so no test can catch it. A mutant is killed when its test fails, including by its cycle watchdog; a build error or a wall-clock time-out is no kill. A row listed in `waivers.tsv` is not run and counts as neither passed nor failed. At most two rows may be waived, each with its reason there, and a run with more fails.

The copies and their builds are placed under `$SR_BUILD_DIR/mutants/`, or `build/mutants/` when it is not set. The retired rows and the reason for each are listed under "Mutants" in `doc/verification.rst`.
