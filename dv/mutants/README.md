# Planted faults

Each row of `mutants.tsv` is a deliberate test bug. `run.py` applies the row to a copy of the
tree in `build/mutant_work` and runs the test that the row names, which has to fail. The
product never carries a row, and no build option turns one on.

## Draws

Rows are drawn by `draw.py` and never chosen or edited by hand. A draw keeps the rows already in
the table and adds its rows after them, and each row takes its test from `unit_tests.tsv` for
the row's unit. Run from the repository root on the table as it stood before them, the commands
below give the same rows.

| rows | command |
|---|---|
| M01 to M30 | not kept with the table |
| M31 to M48 | `python3 dv/mutants/draw.py --per-unit 2 --seed 2026 rtl/svl2_csr.sv rtl/svl2_credit.sv rtl/svl2_quota.sv rtl/svl2_tokens.sv rtl/svl2_repl.sv rtl/svl2_cmo_seq.sv rtl/svl2_io_bridge.sv rtl/svl2_io_read.sv rtl/svl2_io_write.sv` |

## Equivalent rows

`waivers.tsv` holds at most two rows and both are used, so the rows below survive and fail
`make mutants`. No test can kill them.

| row | why the change cannot be seen |
|---|---|
| M31 | `wr_err_q` is read only in `busy_q && wr_err_q`, and `busy_q` resets with it. The first clock edge after reset loads `wr_err_q` from its input, and `busy_q` cannot be set before that edge, so the reset value is never read. |
| M48 | `level_ok` is called with a need of at least 1 and, with at most two banks, at most 6, which is `Levels`. The loop then always assigns `ok`, and its initial value is never returned. |
