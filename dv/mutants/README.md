# Mutation testing

The table `mutants.tsv` holds 30 one-line faults in the unit RTL. They are deliberate test bugs.
Each one is applied to a copy of the repository in the build folder, never to the working tree,
and the copy is run against the unit test named in its row. A fault is killed when that test
fails after it has built. A build error or the wall-clock time-out is not a kill, while the
testbench's own cycle watchdog is.

## The draw

`scripts/mutants.py draw SEED` reads the RTL files of each unit and collects candidate lines. A
candidate is an `if` condition or an assignment that ends on its own line and contains an operator
from the list below. Declarations, `for` headers, lines that name the reset input, lines with a
string, system task or macro, and lines that occur twice in one file are left out, and so are the
assertion files. Reset values are candidates. The candidates are shuffled with GNU `shuf`, fed a
random source made from the seed, and the rows are taken in that order. Every draw records its
seed in a comment line of the table.

The 30 rows are spread over the units in proportion to their lines of logic, with at least two per
unit, and half of them are in control logic. A line counts as control when it is an `if`
condition, when it assigns a signal named for state, valid, ready, enable, select, grant, count or
pointer (or a similar handshake word), or when its right side is a logical or comparison result or
a one-bit constant. Every other line counts as data. The operator of each row is picked from
those that apply to its line with a generator seeded by the seed and the row number, and so is the
place on the line when the operator occurs more than once.

| operator | change |
|---|---|
| eq-ne | `==` becomes `!=` |
| ne-eq | `!=` becomes `==` |
| land-lor | `&&` becomes `\|\|` |
| lor-land | `\|\|` becomes `&&` |
| and-or | binary `&` becomes `\|` |
| or-and | binary `\|` becomes `&` |
| lt-le | `<` becomes `<=` |
| le-lt | `<=` (a comparison) becomes `<` |
| gt-ge | `>` becomes `>=` |
| ge-gt | `>=` becomes `>` |
| plus-minus | `+ 1` becomes `- 1` |
| minus-plus | `- 1` becomes `+ 1` |
| one-zero | `1'b1` becomes `1'b0` |
| zero-one | `1'b0` becomes `1'b1` |
| invert-if | `if (c)` becomes `if (!(c))` |
| swap-ternary | `c ? a : b` becomes `c ? b : a` |
| drop-or-term | the last term of an `\|` or `\|\|` chain, or one before a closing parenthesis, is removed |
| drop-not | a `!` or `~` in front of an operand is removed |

The table is committed before any run. A row leaves it only when its fault does not build or its
line is gone (the old text is no longer found in the file), and a comment line then says so. A
later draw only adds rows. It fills what the table lacks of each unit's share and of each half,
and numbers the new rows after the highest number used so far. The rows M01 to M31 were drawn by
an earlier and longer version of the script, so drawing again with their seeds does not give them
back.

## Running

Run every row with its unit test:

```
make mutants
```

Each row is a make target of its own (`build/mutants/<id>.result`) that starts once the unmutated
test of its unit has passed, so rows run in parallel with each other and with the rest of
`make test`, as many at a time as `JOBS` allows. A row's copy of the repository is in
`build/mutants/<id>/root`, with its build and its `run.log` next to it. The mutated testbench is
built with the unit's own flags, so that `ccache` serves every object that the fault did not
change. The target prints one line per row and closes with `mutants: N passed, N failed`.

A row is killed when its unit test fails after the build, which includes a stop by the
testbench's cycle watchdog or by an assertion. A row passes when it is killed, when it survives
and its disposition column says `equivalent` and its proof holds, or when it survives and the
column says `waived:` followed by the reason. At most two rows may be waived. A row fails when it
survives otherwise, does not build, runs past `MUTANTS_TIMEOUT` (1,800 seconds of wall time) or
has lost its line.

The runner finds a row by its old text. It takes the recorded line when that line still holds the
text, otherwise the one line of the file that does, so a row survives edits that move its line. A
row whose text is gone, or is found on more than one line away from its recorded one, is
reported as `gone`.

You can run one row by itself, or judge the rows that have run:

```
python3 scripts/mutants.py run M03 build/mutants
python3 scripts/mutants.py judge build/mutants
```

An equivalence proof is an eqy configuration `dv/mutants/<id>.eqy`, in which `@GOLD@` and `@GATE@`
stand for the repository and the mutated copy.

## Results

The table was drawn with seed 17988 and committed before any run. The first run, against the
committed RTL and unit tests, killed 27 of the 30 rows. The three survivors changed behavior that
the unit tests did not check, so none of them was equivalent, and each unit test got a stronger
check that kills it:

* M05 left a load that needs two reads in one bank waiting until a squash or reset removed it.
  The forwarding test now requires every kind of load to be answered and two reads in one bank to
  take exactly one cycle more than two reads in different banks.
* M18 miscounted burst lengths when paired and single journal reads mix, so a run of validated
  entries went out partly as 2-beat bursts. The drain test now validates page-aligned runs as a
  whole, in both modes and with varying grant and write-channel rates, and requires bursts of four.
* M29 made core 1's port answer a write burst cut by a rollback only after its beat counter wrapped,
  about 260 cycles late. The core-side test now rolls back just after core 1 starts a write burst
  and requires the rollback to take its shortest length.

M13 later left the table because its line was rewritten, and M31 was drawn in its place with
seed 34764. No row is waived and no equivalence proof was needed. In the first run of the make
target, inside the CI command `make lint elab test mutants`, every row was killed, M31 included.
Six rows (M03, M08, M10, M12, M19 and M26) were found by their old text on lines that had moved
since the draw. With the RTL of the merge that followed, 21 rows sit on moved lines and every row
is still found, but the rows have not been run against that RTL.

| row | unit | class | operator | line | result |
|---|---|---|---|---|---|
| M01 | coreside | control | land-lor | `rtl/srr_core_port.sv:278` | killed |
| M02 | forward | control | zero-one | `rtl/srr_forward_memory.sv:125` | killed |
| M03 | journal | control | land-lor | `rtl/srr_journal.sv:349` | killed |
| M04 | forward | data | or-and | `rtl/srr_forward_memory.sv:105` | killed |
| M05 | forward | data | or-and | `rtl/srr_forward_bank.sv:126` | killed by the new check |
| M06 | coreside | control | drop-not | `rtl/srr_core_port.sv:406` | killed |
| M07 | sequencer | control | eq-ne | `rtl/srr_apb_counters.sv:95` | killed |
| M08 | journal | data | eq-ne | `rtl/srr_journal.sv:720` | killed |
| M09 | sequencer | control | zero-one | `rtl/srr_apb_regs.sv:379` | killed |
| M10 | journal | control | land-lor | `rtl/srr_journal.sv:494` | killed |
| M11 | checkpoint | control | ne-eq | `rtl/srr_checkpoint_file.sv:102` | killed |
| M12 | journal | control | invert-if | `rtl/srr_journal.sv:445` | killed |
| M14 | forward | control | zero-one | `rtl/srr_forward.sv:423` | killed |
| M15 | forward | control | drop-or-term | `rtl/srr_forward.sv:439` | killed |
| M16 | drain | control | gt-ge | `rtl/srr_drain_lane.sv:150` | killed |
| M17 | coreside | data | one-zero | `rtl/srr_core_port.sv:398` | killed |
| M18 | drain | data | plus-minus | `rtl/srr_drain_lane.sv:259` | killed by the new test |
| M19 | journal | data | and-or | `rtl/srr_journal.sv:470` | killed |
| M20 | drain | control | eq-ne | `rtl/srr_drain.sv:437` | killed |
| M21 | checkpoint | data | swap-ternary | `rtl/srr_checkpoint_stream.sv:206` | killed |
| M22 | journal | data | drop-not | `rtl/srr_journal_inflight.sv:71` | killed |
| M23 | drain | data | eq-ne | `rtl/srr_drain.sv:209` | killed |
| M24 | coreside | data | one-zero | `rtl/srr_core_port.sv:402` | killed |
| M25 | checkpoint | data | one-zero | `rtl/srr_checkpoint.sv:178` | killed |
| M26 | sequencer | data | swap-ternary | `rtl/srr_sequencer.sv:114` | killed |
| M27 | sequencer | data | one-zero | `rtl/srr_apb_regs.sv:291` | killed |
| M28 | hsiao | control | eq-ne | `rtl/srr_hsiao_dec.sv:48` | killed |
| M29 | coreside | data | minus-plus | `rtl/srr_lockstep_axi.sv:175` | killed by the new test |
| M30 | hsiao | data | and-or | `rtl/srr_hsiao_enc.sv:25` | killed |
| M31 | sequencer | control | zero-one | `rtl/srr_apb_regs.sv:201` | killed |

In that CI run the rows started as soon as the unmutated test of their unit had passed and shared
the job slots with the top-level runs, so the mutants have no wall time of their own. The six
journal rows finished last, because every one of them built the journal testbench from scratch.

The rows were run again with `make lint elab unit-test mutants formal` and `JOBS=2` on a clean
clone, after the journal testbench and the unit build flags changed (README, CI time). All 30 rows
were killed, against the RTL of that commit, on which 25 rows sit on moved lines and are found by
their old text. The rows took 6.2 minutes of CPU time together, 19 to 28 s for each journal row
and 4 to 20 s for the others.
