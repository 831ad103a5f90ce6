# Mutant Equivalence Proofs

## 1. Method

Some rows of the mutant table survive because they cannot change what a module shows at its ports, for example a reset value that is overwritten before it is read, or a write through an index outside the array. Such a row is shown equivalent to the original by an unbounded proof instead of a test.

`prove.sh ID` works on any row whose file holds exactly one module and is part of `rtl/blr_slice.f`. It copies `rtl/` to `build/proofs/ID/copy`, applies the row there with `mutants/apply.py` and renames the mutated module to `NAME_mutant`. Yosys elaborates the original module alone with its default parameters and writes its ports to JSON. From that port list the script writes a miter that drives the original and the mutated module from the same free inputs. Inputs are connected through a streaming concatenation, so enum and struct ports take the flat vector. Reset (`rst_ni`) is forced low in the first step and is a free input shared by both instances after that. From the second step on every output of the two instances must be equal (one immediate assertion on the concatenated outputs).

The miter is read with `read_slang -DSYNTHESIS -DBLR_NO_SVA` together with the whole slice file list, prepared with `prep`, flattened, and its memories are mapped to flops. Registers and memories without a reset are given a start value of zero in both instances with `setundef -zero -init`, because independent free start values would report differences that come only from uninitialized data. SymbiYosys then runs two engines on the result with `async2sync`. The first one to finish decides:

| Engine          | Use                                                                          |
|-----------------|------------------------------------------------------------------------------|
| `abc pdr`       | Property-directed reachability on the miter as it is, and the counterexample of a failing row |
| `abc scorr; pdr` | Signal correspondence first, which merges the registers that the two instances hold equal by induction from the start state, then PDR on what is left |

The generated miter, netlist and `.sby` file are written at run time and are not kept in the repository.

The script prints one line and exits 0 only for `PROVED`:

| Result      | Meaning                                                                  |
|-------------|--------------------------------------------------------------------------|
| `PROVED`    | an engine converged, so the outputs are equal in every reachable state   |
| `FAILED`    | a counterexample trace was written under `build/proofs/ID/proof`         |
| `UNDECIDED` | missing tool, file with more or fewer than one module, file outside the slice, line changed, elaboration error or time-out |

## 2. Results

The results below were measured with `bash mutants/proofs/prove.sh ID`, which `make mutants` also runs for every surviving row. Time is the wall-clock time of the proof step, on the default configuration (`BLR_SETS` 2048), on a shared and loaded machine.

| Row | Module               | Change                                   | Result | Time  |
|-----|----------------------|------------------------------------------|--------|-------|
| M01 | `blr_tracker_entry`  | `stash_q` reset 0 to 1                   | PROVED | 2 s   |
| M13 | `blr_tracker_entry`  | `way_rsv_q` reset 0 to 1                 | PROVED | 2 s   |
| M16 | `blr_tracker_entry`  | `data_in_q` reset 0 to 1                 | PROVED | 2 s   |
| M24 | `blr_mem_wr`         | `g_retire` loop runs to `t <= Trackers`  | PROVED | 190 s |
| M19 | `blr_tracker_entry`  | `rsp_op_o` compare inverted              | FAILED | 2 s   |
| M23 | `blr_tracker_entry`  | `wait_bi_o` compare inverted             | FAILED | 2 s   |
| M26 | `blr_tracker_entry`  | `way_rsv_o` AND changed to OR            | FAILED | 2 s   |
| M17 | `blr_tracker_chain`  | `retire` block term inverted             | FAILED | 651 s |

M17, M19, M23 and M26 are not equivalent and were run to show that the miter can fail. M24 was proved by the `abc scorr; pdr` engine. Plain `abc pdr` had not converged on it after four minutes. The proved rows cannot be killed by any test that starts with a reset.

## 3. Limits

The proof covers the module alone with unconstrained inputs, so it holds in any environment. The following are not covered:

- `async2sync` models the asynchronous reset at clock steps only, so reset release between clock edges is not examined.
- Registers and memories without a reset start at zero in both instances. A difference that only another start value of such a register would show is not examined.
- The assertion macros are removed by `BLR_NO_SVA`, so a change in assertion behaviour is not compared. None of the proved rows changes a signal that an assertion of its module reads.
- Out-of-range constant selects are read with slang's `index-oob` diagnostic as a warning, as Verilator reads them, so such a write is dropped as the language rules say. M24 relies on this.
- Only the default `BLR_SETS` and the module's default parameters were elaborated.
- A file with more than one module, and a row outside `rtl/blr_slice.f`, give `UNDECIDED`.
