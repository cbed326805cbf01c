# Planted faults

Each row of `mutants.tsv` is a deliberate test bug. `run.py` applies the row to a copy of the
tree in `build/mutant_work` and runs the test that the row names, which has to fail. The
product never carries a row, and no build option turns one on.

## Outcomes

`run.py` prints one outcome a row and fails the run unless every row is killed, equivalent or
waived.

| outcome | meaning | passes |
|---|---|---|
| killed | the row's test failed | yes |
| equivalent | the test passed and every proof script of the row passed in the same run | yes |
| waived | the test passed and `waivers.tsv` names the row | yes |
| survived | the test passed and the row has neither proof scripts nor a waiver | no |
| not proved | the test passed and a proof script failed, stopped with an error, found no tool or ran past its limit | no |
| no build | the copy failed lint, or the top-level build of the test failed | no |
| timeout | the test ran past `--timeout` | no |
| gone | the row's text is no longer in its file | no |

## Builds

A row's test is built the way `make ci` builds its tests, with Verilator's line and cover-point
coverage (`--coverage-line --coverage-user`), and the coverage data of the row's run is never
read. The compiler cache then holds the objects of the CI test builds for every generated file
that the row leaves unchanged, so a row compiles only the files that hold the changed module.
Coverage counters change nothing that a test checks, and a row is still killed only by its test
failing.

| rows | built | time of each row | compilations found in the cache |
|---|---|---|---|
| M07, M08 (`unit-mem`, CfgSmall) | without coverage | 732 s, 401 s | 17 of 34 |
| M07, M08 (`unit-mem`, CfgSmall) | with coverage | 330 s, 201 s | 37 of 42 |

Both runs used `--jobs 1 --test-jobs 2` and started from a copy of the same compiler cache, which
held only the coverage build of the memory unit test, as `make ci` leaves it. The machine was
shared, at a load of about 48 on eight cores. A row's time includes the lint of its copy.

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

A row that no test can kill is proved equivalent by the scripts `equiv/<row>_<build>.eqy` or
`equiv/<row>_<build>.sby`. `run.py` runs them after the row's test has passed, in a folder
where `gold` is the shipped tree and `gate` is the copy with the row applied. The row counts as
equivalent only when every script of the row passes in that run. A script that fails, stops
with an error, finds no tool or runs past `--proof-timeout` (1,800 s) leaves the row a failing
survivor. Each script compares the unit with its real ports at the build that the row's test
uses, and at the full build where the proof finishes.

| row | why the change cannot be seen | script | method | result |
|---|---|---|---|---|
| M31 | `wr_err_q` is read only in `busy_q && wr_err_q`, and `busy_q` resets with it. The first clock edge after reset loads `wr_err_q` from its input, and `busy_q` cannot be set before that edge, so the reset value is never read. | `M31_small.sby`, `M31_full.sby` | miter of the two units, started from reset, unbounded proof by abc pdr | CfgSmall proved in 161 s, CfgFull in 182 s |
| M48 | `level_ok` is called with a need of at least 1 and, with at most two banks, at most 6, which is `Levels`. The loop then always assigns `ok`, and its initial value is never returned. | `M48_small.eqy`, `M48_full.eqy` | eqy with registers matched by name, sat on each partition | CfgSmall proved in 36 s, CfgFull in 34 s |

The miter of M31 joins the outputs of both units into one assertion, merges the cells that are
identical in both, and takes the state after one reset cycle as its initial state. Registers without a reset and the FIFO array start at
zero in both units. The changed register feeds none of them, so both units hold the same
values there whatever they start from.

The times are wall-clock times of one `make mutants MUTANT_JOBS=2` run, with a single solver
process a script.

Only a survivor can be waived, by a line of `waivers.tsv`, and the file holds at most two rows.

| row | why the change cannot be seen | proof |
|---|---|---|
| M02 | With one depth tile the address has at most `TileAddrBits` bits, so `addr_i >> TileAddrBits` is zero and the changed condition selects the same tile. | eqy proved the 200x34 and 256x32 shapes, and did not finish the 16x576 shape in 900 s |
| M10 | The changed assignment sits inside `if (j != k)`, where `k <= j` and `k < j` are the same condition. | eqy on the full build did not finish. On CfgSmall, eqy with the RAM array mapped to flops made 3,770 partitions and proved about one a second, eqy with the RAM wrapper as a black box failed in its partition step, and the miter proof by abc pdr was stopped at frame 4 after four and a half minutes |
