# Tracker Entry Mutant Equivalence Proofs

## 1. Method

Some rows of the mutant table survive because they change only the reset value of a register in `blr_tracker_entry` that allocation overwrites before it is read. Such a row is shown equivalent to the original by an unbounded proof instead of a test.

`prove.sh ID` copies `rtl/` to `build/proofs/ID/copy`, applies the row there with `mutants/apply.py` and renames the mutated module to `blr_tracker_entry_mutant`. It then writes a miter that drives the original and the mutated entry from the same free inputs. Reset is forced low in the first step, and from the second step on every output of the two instances must be equal (one immediate assertion on the packed outputs). After the first step `rst_ni` is a free input shared by both instances. The design is read with `read_slang -DSYNTHESIS -DBLR_NO_SVA`, prepared with `prep` and `async2sync`, and proved by SymbiYosys with the `abc pdr` engine. The generated miter and `.sby` file are written at run time and are not kept in the repository.

The script prints one line and exits 0 only for `PROVED`:

| Result      | Meaning                                                              |
|-------------|----------------------------------------------------------------------|
| `PROVED`    | PDR converged, so the outputs are equal in every reachable state     |
| `FAILED`    | a counterexample trace was written under `build/proofs/ID/proof`     |
| `UNDECIDED` | missing tool, row not in the entry, line changed, error or time-out  |

## 2. Results

The results below were measured with `bash mutants/proofs/prove.sh ID`, which `make mutants` also runs for every surviving row. Time is wall-clock time of the whole script, including elaboration, on the default configuration (`BLR_SETS` 2048).

| Row | Change                               | Result      | Engine    | Time |
|-----|--------------------------------------|-------------|-----------|------|
| M01 | `stash_q` reset 0 to 1               | PROVED      | `abc pdr` | 2 s  |
| M13 | `way_rsv_q` reset 0 to 1             | PROVED      | `abc pdr` | 3 s  |
| M16 | `data_in_q` reset 0 to 1             | PROVED      | `abc pdr` | 3 s  |
| M19 | `rsp_op_o` compare inverted          | FAILED      | `abc pdr` | 3 s  |
| M23 | `wait_bi_o` compare inverted         | FAILED      | `abc pdr` | 3 s  |
| M26 | `way_rsv_o` AND changed to OR        | FAILED      | `abc pdr` | 3 s  |
| M17 | row is in `blr_tracker_chain.sv`     | UNDECIDED   | not run   | none |

M19, M23 and M26 are not equivalent and were run to show that the miter can fail. The three proved rows are equivalent to the original design and cannot be killed by any test that starts with a reset.

## 3. Limits

The proof covers the entry alone with unconstrained inputs, so it holds in any environment. The following are not covered:

- `async2sync` models the asynchronous reset at clock steps only, so reset release between clock edges is not examined.
- The assertion macros are removed by `BLR_NO_SVA`, so a change in assertion behaviour is not compared. None of the three proved registers is read by an assertion of the entry.
- Only the default `BLR_SETS` was elaborated.
- Only rows in `blr_tracker_entry.sv` can be run. Other units would need their own miter.
