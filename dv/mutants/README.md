# Mutants

Every row of `mutants.tsv` is a deliberate test bug: a one-line fault that is
applied to a copy of the tree, never to the product, and run against the tests
named in its row. `mutants.py draw` picks the lines with `shuf` on a fixed random
source, alternating control and data lines, and picks the fault from a fixed
operator list.

## Rules

- The table is committed before any of its rows is run. Rows 1 to 4 broke this
  rule: they were first run before the table was committed.
- A row leaves the table only when it does not build or its line is gone. Later
  draws only add rows.
- A row is killed when one of its tests fails, the testbench's cycle watchdog
  included. A build error or a time-out, of CPU or wall time, is no kill.
- A survivor gets a new test or is proved equivalent with eqy. At most two rows
  are waived, each with its reason in the row.
- Tests were added to rows 7, 10, 15 and 20 after those rows survived. The tests are
  named in the notes below.

## Running

`make mutants` runs the rows of every unit whose own tests pass. CI starts it as
soon as the unit testbenches of `make test` are built, and its outcomes count only
when `make test` passes. Each row's tests run in the order of the row and stop at
the first kill. A row whose waiver starts with "equivalent" runs no test. Its eqy
proof runs in the same `make mutants`, and the row counts only when that proof
passes. A proof that fails, runs past `EQUIV_TIMEOUT` seconds of wall time (900 by
default) or cannot start fails the row. The proof takes the mutated module alone, at
the parameters named in the waiver or else at its defaults. `make mutants-equiv`
runs the same proofs without the tests. When the designers have moved a line, the
row is applied to the only line that still holds its old text. Where several lines
hold it, the row fails as "line moved", because the nearest copy can be another
statement, and its line number must be set again to the statement that was drawn. A
row whose old text is found nowhere in its file fails as "line gone". Neither is a
kill.

`make mutants` passes `COVERAGE` from its environment to the builds of the rows. CI
sets it as for `make test COVERAGE=1`, because a row then shares its objects with
that build. Where ccache is installed, a row's build takes the objects of the unchanged
testbench that `make test` compiled before it, so only the generated files that the
change alters are compiled again. Row 21's build took 8 CPU seconds against 75 for
the unchanged testbench, while row 31, whose loop bound changed the unrolled code,
took 95.

| id | outcome as last run | note |
| --- | --- | --- |
| 1 | removed | its line changed when the scan condition was rewritten, replaced by row 32 |
| 2 | killed | by `acq_sequence`. Its text appears twice in pdsp_acq since the scan keeps its own range, and its line number names the fine pass's clear, where it was drawn. The other copy, at the scan start, is a line where the fault changes nothing |
| 3 to 6, 8, 9, 12 to 14, 17, 18, 21, 23, 25, 28 to 30 | killed | on this tree's RTL |
| 7 | killed | by `csr_regs_nomon` on this tree's RTL, added to the row after the row survived `csr_regs` |
| 10 | killed | by `egress_lanes_80`, added after the row survived the 16-lane tests, where the fill counter wraps at a power of two, killed again on this tree's RTL |
| 11 | proved equivalent | saturating at equality stores the same value. pdsp_ingress_frac has no lane count, and its defaults (IN_W 11, OUT_W 12) are the widths that pdsp_ingress_lane gives it, so the proof runs at the shipped size. It took 30 s of wall time in `make mutants` |
| 15 | removed | its line left with the timing detector's own CORDIC, which the shared vectoring CORDIC replaced. It had been killed by `tr_det_exact`, added to the row after the row survived. Replaced by row 33 |
| 16 | removed | its line left when the step size became a registered function of the configuration, replaced by row 34 |
| 19 | killed | by `carrier_aposteriori` on this tree's RTL |
| 20 | killed | by `carrier_aposteriori_reset` on this tree's RTL. The test was added to the row after the row survived the others, and on earlier RTL the row survived it too |
| 22 | removed | does not build: slang rejects the out-of-range port connection |
| 24 | waived | see the row |
| 26 | removed | its line left when frame's step erasure became hold decisions, replaced by row 35 |
| 27 | killed | by the cycle watchdog of `frame_slips`, on the reset of frame's output registers where it was drawn. Its recorded line had fallen behind the code, and the nearest copy of its text was the reset of the realignment reach, a different statement, so runs before its line was set again may have mutated that one |
| 31 | removed | drawn to replace 22 and waived like row 24. Its loop over the lanes of pdsp_cpe's weighted sum became the generate loop of pdsp_cpe_lane, where the same fault does not build, because slang rejects the out-of-range port connection |
| 32 | killed | by `acq_sequence`, drawn with rows 33 to 35 to bring the table back to 30 rows, and committed before it ran |
| 33 | killed | by `tr_reset` |
| 34 | killed | by `eq_adapt` |
| 35 | killed | by `frame_slips`, through the assertion `a_valid_after_reset` of pdsp_frame_out, added after the row survived `frame_slips`, `frame_events` and `frame_start_lanes`, because no check looked at the output valid in reset |
