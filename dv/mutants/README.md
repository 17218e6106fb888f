# Mutants

Every row of `mutants.tsv` is a deliberate test bug: a one-line fault that is
applied to a copy of the tree, never to the product, and run against the tests of
its unit. `mutants.py draw` picks the lines with `shuf` on a fixed random source,
alternating control and data lines, and picks the fault from a fixed operator list.
Rows are only ever appended. A row leaves the table only when it does not build or
its line is gone.

`make mutants` runs the rows, and `make mutants-equiv` proves the rows marked
equivalent with eqy. A build error or a wall-clock time-out is not a kill.

| id | outcome as last run | note |
| --- | --- | --- |
| 1 to 6, 8, 9, 12 to 14, 16 to 19, 21, 23, 25 to 30 | killed | |
| 7 | killed | by `csr_regs_nomon`, added to the row after the row survived `csr_regs` |
| 10 | killed | by `egress_lanes_80`, added after the row survived the 16-lane tests, where the fill counter wraps at a power of two |
| 11 | proved equivalent | saturating at equality stores the same value |
| 15 | survived | the timing detector's sign fold at a determinant of exactly zero, no test yet |
| 20 | survived | a reset value in foe's a-posteriori feedback path, survived `carrier_aposteriori_reset` too, and its equivalence proof did not finish in 20 minutes |
| 22 | removed | does not build: slang rejects the out-of-range port connection |
| 24 | waived | see the row |
| 31 | survived | drawn to replace 22, and like row 24 its extra loop iteration writes past the per-lane array |
